Verification
============

The top-level testbench drives ``hf_pmc_top`` at its ports and checks every
response against a C reference model. The model and the tests are written
from the interface specification and the ECC specification, never from the
RTL. The testbench runs on Verilator with ``--timing`` and ``--assert``, so
the assertions inside the design are checked in every test. The hardest
units have testbenches of their own, and SymbiYosys proves a few properties
at small sizes.

Top-level testbench
-------------------

============================= ================================================================================
File                          Contents
============================= ================================================================================
``dv/tb/hf_tb_top.sv``        Clock, reset, the design, the port models, the watchdog and every test
``dv/tb/hf_tb_host.sv``       Host link model and scoreboard, one per host port
``dv/tb/hf_tb_axi_mem.sv``    AXI memory model and protocol checker, one per subchannel port
``dv/tb/hf_tb_apb.sv``        APB driver and register checker
``dv/tb/hf_tb_tests_*.svh``   Tests of the register block, extents, containment, corrector, error manager,
                              scrubber and sparing, cover points, silent hosts, context shares and the
                              random test
``dv/tb/hf_tb_regs.c``        Register table built from ``sw/include/hf_pmc_regs.h``
``dv/tb/hf_tb_pkg.sv``        DPI imports, test knobs, counters, random generator, register model
``dv/model/hf_model.c``       Reference model and the stored memory contents
``dv/model/hf_model_err.c``   Reference model of the error manager
``dv/model/hf_rs.c``          RS(80,64) codec used by the model
``dv/tests/top_tests.txt``    Test list with seeds and builds
``dv/tests/known_issues.txt`` Tests that fail because of the design or an open question, with reasons
============================= ================================================================================

The testbench is synchronous. Each model samples the design's outputs on the
rising clock edge and drives its inputs with nonblocking assignments, so a
handshake is seen by both sides on the same edge. Every random choice is drawn
from xorshift generators seeded by ``+seed``, one stream per model, and the
design starts from random flop values (``+verilator+rand+reset+2``).

Port models
~~~~~~~~~~~

Each host model sends a request only while it holds a request credit. It
returns response credits at random, at a programmable rate, and never lets
the block hold more than ``RspCreditMax`` of them unless a test asks for that
violation. Tags come from a free list, taken from either end so that a freed
tag is often reused at once. A host sends queued directed requests first and
otherwise draws random traffic with programmable rates of reads, partial
writes, poison, decode misses and accesses to a small set of hot lines. When
a request is sent, the model returns the outcome to expect, which the host
keeps under the tag and compares field by field with the response.

A test can time a queued request against an event of the port. The host
model then raises the port reset input itself one cycle before, with or after
the beat, gives one response credit in the cycle before the beat, or sends
the beat at the falling clock edge of the cycle in which the event shows: the
response of the beat's tag, the setup or access phase of a commit on APB, or
the first cycle of a register port reset. While such a request waits, the
host sends no other beat.

Each subchannel port has a memory model that stores WDATA and WUSER as they
are written. Reads return after a programmable latency with random jitter,
responses to different IDs are reordered at random, and AR, AW and W ready
are driven low at random. A line can answer every read with SLVERR on RRESP
or every write with SLVERR on BRESP (the write is then not stored). A stuck
fault table per subchannel, rank and device XORs a pattern into the device's
eight bytes, replaces them with a fixed pattern, or replaces them with
garbage that differs from line to line, on every read. The model checks the
manager side of the port: valid and payload held until ready, AxLEN 0,
AxSIZE 6, AxBURST INCR, line-aligned addresses, WSTRB all ones, WLAST set,
ARID below 128 and AWID below 64, no ID reused while outstanding, and no
command to a line while a write to it is outstanding, or a write while any
command to it is. A test can name lines that only a discarded write beat
addresses, and an AW to one of them fails the test.

The APB driver runs the accesses that tests queue and checks every one. The
register model behind it takes every offset, field mask, reset value and kind
from the C register header through ``dv/tb/hf_tb_regs.c``, so a header that
differs from the design fails the register tests. The driver expects
``PSLVERR`` exactly where the access rules of the interface specification
give it, zero data with every refused read, the shadow word from a CFG read
and the header's value from ``ID`` and ``BUILD``.
From ``rst_ni`` until the first request beat, port reset or register write,
every status register must also read its reset value. The header gives no
reset values for status registers, so ``dv/tb/hf_tb_regs.c`` takes them from
the register table of the interface specification (``EVQ_HEAD1`` reads
0x0000000F and every other status register zero).

A commit is followed in the model at the edge after its setup phase. When it
changes a window or the injection, re-arms an injection or starts an extent
command, each host model predicts every outstanding request a second time
under the new map. A response must match one of the two predictions, and
within one host no request may match only the old map after an earlier one
has matched only the new map. A write in flight at such a commit may land
under either map, so both of its lines become unknown. A commit of other
settings, such as ``HOST_CTRL``, leaves every expectation as it is.

Reference model
~~~~~~~~~~~~~~~

The model holds the default decoder windows and the static partition, the
contents of every line as its owner sees them (data, poison, and whether the
contents are known) and the stored codewords. A line that was never written
holds a fixed pattern derived from its subchannel and address, encoded as a
valid codeword, so data from any other line never matches it.

For each request the model decodes the window, the subchannel and the line,
checks the permission of the extent and predicts the status, kind, poison
flag and data. Writes are applied and reads predicted when the request is
sent, which is exact because one host's requests to one line are ordered and
no line is writable by two hosts. A partial write merges by mask into the
line that its read returns. A poisoned write poisons the line, a partial
write to a poisoned or uncorrectable line leaves it poisoned and a full write
clears it.

A write that times out leaves its line unknown, unless a later full write of
the same host to that line was sent before the timeout response arrived. If
the timed-out write is stored, it keeps its place ahead of the later write,
so the line holds the later write either way. When a line becomes unknown,
every write of it still in flight may still reach the port once, also after
a later full write has made the line known again.

A violation's event is predicted when the request is sent. The host link
counts the request credits, so it knows whether a request has left the
ingress queue, which lies ahead of the firewall. When a violation times out
while its credit is still out, it has not reached the firewall and its event
is withdrawn. When it times out after its credit came back, the model cannot
tell whether the firewall checked it before the timeout, so its event is
optional. The comparisons of the event queue leave withdrawn events out and
pass over optional events that no record matches, and an optional event that
was not found may be counted in an overflow record or not.

A read is classified by passing the stored codeword, with the injected device
faults applied, through the codec. A zero remainder gives the data, the
poison marking or an AXI read error gives poison, and any other remainder is
decoded (in erasure mode once the device is marked). A decodable line is
expected corrected and any other line poisoned. A decode to a wrong codeword
is counted as a miscorrection, for which either the decoded data or poison is
accepted. ``+corrector=0`` makes the model expect poison for every line that
needs correction (``HF_MODEL_CORRECTOR_DEFAULT`` in ``dv/model/hf_model.h``
is 1).

The model counts, per subchannel, the line reads that are corrected and those
that are uncorrectable or answered with an AXI read error. The corrector tests
and dev_fault compare them after the last response with two status counters
of ``hf_pmc_top`` (``g_subch[s].corr_lines_q`` and
``g_subch[s].uncorr_lines_q``). A subchannel with reads that the model cannot
predict is skipped, and the log says so.

A write in flight at a port reset, a fatal error or ``rst_ni`` may or may not
land. The writes that land are always the oldest of one host's writes to the
line, so the line then holds one of a few versions. The model keeps every
write as pending until its completion, and at a reset it turns the port's
pending writes into the set of versions of each line. A later read must match
one of them, a partial write is merged into each and a full write leaves one.
A line with more than eight versions becomes unknown. The request beats of
cycles ``t - 1`` and ``t`` of a port reset, and every beat after a request
protocol error, are discarded by the port. The host model never gives the
model a beat after a protocol error, and at a port reset it takes the beats
of ``t - 1`` and ``t`` back, newest first: a write leaves its line's pending
writes and the line gets back its versions from before it, and a read or merge
read is no longer expected on the port. A write that is not its line's newest
pending write leaves the line unknown. A discarded write that reaches memory
is therefore a write that the model cannot account for. A write of the reset
port that reaches memory later must store one of the line's versions, or the
version the line already holds. A scrub write-back of such a line adds the
version it writes and keeps the others, because a write of the reset port may
still land after it. Timed-out writes and writes answered with an
AXI error also leave their line unknown, and a read of an unknown line is
checked for its status only until a full write makes the line known again.

The model follows the error injection of the register block. A write to the
programmed subchannel and rank, made while the injection is active, is stored
with the pattern XORed into the programmed device, and a once-injection
disarms itself at its first write. The pattern is kept with the version of
the line that the write made. The design applies the injection when it
encodes a write, which can come after a commit that changes it, so a commit
that changes or re-arms the injection makes unknown every line of a write in
flight on the old or new injection rank, and every line of a write that a
port reset let go before the port has reported its reset done.

The model holds the extent table and each host's windows, and a window or
extent command changes them at the commit. The extent stays changing until
the testbench has read the command's end in ``EXT_STATUS``. A request whose
permission differs before and after the command, sent while the extent is
changing or answered after it, may be served or refused. The model predicts
it as served and applies a write with an undo record. If the response is
``HF_ST_PERM_ERR``, the scoreboard accepts it with no data and the model
restores the line to its state before the earliest refused write of the run
(the writes from the line's first write after the previous release to the
end of this one). A refusal that cannot be taken back exactly (a write sent
during an add, a line written by a later run, or a line whose contents were
lost after the earliest refused write) leaves the line unknown. Every other
access to an extent that the host does not hold at send time must be
refused.

At the end of every test the model compares every stored line with the
codeword it expects, and accepts the poison marking where a scrub may have
written it. Before these checks the testbench waits up to 4,000 cycles for
every subchannel port to have no command outstanding for 200 cycles in a row.
It then ends the background reads that wrote nothing, so a read that needed a
write-back and got none fails the test. A test that ends with a sparing run
still going keeps its ports busy, and its log says that open reads were not
closed. Every top-level test fails on a write that the model cannot account
for (see Scrubber and sparing tests). You can follow one line through the
model by setting ``HF_MODEL_TRACE`` to the subchannel and the line address in
hex (for example ``1:e7ef33e2``).

For inline encryption the model has its own AES-128 and XTS-AES-128 in
``dv/model/hf_aes.c``, written from FIPS 197 and IEEE Std 1619. It expands the
key schedule forward from the cipher key and backward from the last round key,
decrypts from either, and encrypts or decrypts a 64-byte line as four blocks
under the tweak input subchannel * 2^32 + line address, as the architecture
gives it. ``dv/model/hf_aes_dpi.c`` exports these functions to testbenches
(``hf_model_aes_*`` and ``hf_model_xts_*``), with byte k of a block or key in
bits [8k+7:8k]. No top-level test uses them yet.

The request model uses the same functions once encryption is switched on with
``hf_model_set_encrypt`` or with the ``BUILD`` word (bit 3) through
``hf_model_set_build``. The setting is kept across ``hf_model_init``, which
clears every key ID as ``rst_ni`` does. Switched off, which is where every
current testbench leaves it, the model ignores the key ID of extent commands
and behaves as before. Switched on, each extent holds the key ID that its add
or share named, and each key ID holds its keys, owner, valid bit and extent
count. The versions of a line hold the bytes that AXI carries, so a keyed
line holds ciphertext and every check of the stored word, the scrubber and
sparing work on it unchanged. A write is encrypted under the extent's key ID
when it is sent, and a read is decrypted under the key ID and keys of that
moment, which is the rule the key command's wait gives. A partial write of a
poisoned or uncorrectable keyed line is merged over the bytes the read
received and encrypted.

================================ =================================================================
Entry point                      Use
================================ =================================================================
``hf_model_ext_cmd_key``         Extent command with the key ID of ``EXT_CMD`` [13:8]
``hf_model_ext_event``           ``EVQ_HEAD1`` and ``EVQ_HEAD0`` of the ``HF_EV_EXT_ERR`` of a
                                 refused extent command, with its ``why``
``hf_model_key_cmd``             Key command with K1 and K2 as 128-bit vectors; ``blocked`` marks
                                 the partition load or an extent command of the same commit.
                                 Returns the reason, or -1 without encryption
``hf_model_key_settled``         The testbench has read the end of a key command that was taken
``hf_model_key_event``           ``EVQ_HEAD1`` and ``EVQ_HEAD0`` of the ``HF_EV_KEY_CMD`` event
``hf_model_key_status``,         ``KEY_STATUS`` and ``KEY_INFO[k]``
``hf_model_key_info``
``hf_model_key_reasons``,        Every reason that applied to the last key or extent command,
``hf_model_ext_reasons``         where the specification gives no order among them
``hf_model_line_word``           The word a write of the line puts on AXI
================================ =================================================================

Scoreboard
~~~~~~~~~~

The host and memory models check the four invariants of the requirements:

* Every response is the expected data, the corrected data or poisoned. A
  response with clean data that differs from the model fails.
* Every request gets exactly one response. A response to a tag that is not
  outstanding fails, a request without a response for longer than the
  timeout fails, and the test drains every request before it ends.
  ``HF_ST_TIMEOUT`` is accepted only in tests that expect it and only after
  the programmed timeout.
* No host sees another host's extent. Error responses must carry zero data
  and no poison, and the fixed pattern of unwritten lines makes data from any
  other line a mismatch.
* Same-line order holds per host, because the model predicts each read at
  the moment it is sent.

A watchdog fails the test when requests are outstanding and nothing moves for
5,000 cycles, and every test has a cycle budget.

A port reset opens at the edge where the host link first sees it (the input
one cycle after it is driven, because the port registers it, or the commit of
a register request). From the next edge on, a response or a request credit is
an error until the port leaves reset. The port has left reset at its first
request credit, which must come after ``host_port_rst_done_o`` has been seen,
after a cycle with the request low, and with ``host_fatal_o`` low. Every
request outstanding at the reset is dropped from the scoreboard, so an old
request answered after the reset fails as a response to a tag that is not
outstanding or as a mismatch. The beats of ``t - 1`` and ``t`` are dropped
in the same way, but they are not old requests (see Reference model). ``host_port_rst_done_o`` high before any port
reset is an error. The host link returns no response credits during a port
reset and starts again from zero after it.

Running the tests
~~~~~~~~~~~~~~~~~

You run the whole suite with::

    make test-top

It builds ``build/top`` and ``build/top_min`` from ``rtl/hf_pmc.f`` and runs
every test of ``dv/tests/top_tests.txt`` on its fixed seed and builds
(``make test-top-default`` and ``make test-top-minimal`` run one build). A
test listed in ``dv/tests/known_issues.txt`` is run and reported as
``KNOWN`` without failing the target, and a test that does not apply to the
minimal build is reported as ``SKIP``. Every log is kept in the build folder
as ``NAME.SEED.log``. To run one test, call the binary with the test name and
a seed::

    build/top/Vhf_tb_top +test=same_line +seed=9 +verilator+seed+9 +verilator+rand+reset+2

Each test prints its progress and ends with ``NAME: N passed, M failed``,
where N counts the checked responses, handshakes and stored lines, and the
binary exits with a nonzero status on any failure.

Tests
~~~~~

========================== =========================================================================================
Test                       Stimulus and checks
========================== =========================================================================================
rd_basic                   Reads of unwritten lines on every subchannel and at both ends of the window
wr_full                    Full writes and reads back, repeated writes to one line
wr_partial                 Byte-masked writes with single-byte, alternating, half and random masks, on written and
                           unwritten lines
poison                     Poisoned full and partial writes, partial writes to a poisoned line, full writes that
                           clear poison
decode_miss                Every opcode beyond the window and at its last line, ``HF_ST_DECODE_ERR`` with zero data
perm_err                   A second window of every host committed onto the next host's extents, reads, full and
                           partial writes there give ``HF_ST_PERM_ERR``
perm_pool                  Foreign reads, full writes and partial writes through a second window over host 7's pool
                           extents, ``HF_ST_PERM_ERR`` with no data and memory unchanged
ext_release_inflight       Host 7 writes one extent with full and partial writes, the extent is released with writes
                           in flight and added to host 1, which reads back exactly the writes that landed
ext_stall_dr8              Release while host 7's writes wait in the check stage behind a stopped subchannel, then
                           add to host 0
ext_withhold_dr9           Release beside a host that withholds responses, then the release of that host's extent
                           times out naming it, with commands refused while it runs, and a retry while the host is
                           still silent times out again
ext_reassign_r21           Handoff from a host that withholds responses, the new owner's accesses must finish within
                           2,000 cycles
ext_share                  Read-only share read by two hosts, writes of a third host and of the sharers refused,
                           share released under reads
ext_events                 Status and events of a release and of refused commands
ext_timeout_closed         Release held by a 3,000-cycle memory times out, the extent stays closed to adds and
                           hosts, a retry times out again, and a retry after memory answered frees it for an add
ext_release_retry          Release of host 2's extent times out while host 2 takes no responses, and so does a
                           retry. After a port reset of host 2 a retried release completes, host 4 gets the extent,
                           reads host 2's data and writes and reads its own, and host 2 is refused
ext_random                 Twelve random handoffs of pool extents under random traffic from every host
axi_rresp                  Lines that answer reads with SLVERR, read poisoned also after full and partial writes
axi_bresp                  Lines that answer writes with SLVERR, ``HF_ST_MEM_ERR`` for full and partial writes
same_line                  Per host, write then read, read then write, two writes, partial write then read and 70
                           reads followed by a write, under random backpressure and reordering
ptl_poisoned               Partial writes to a poisoned line and to a line with two failed devices, which must read
                           poisoned even after the devices recover
dev_fault                  Faults from one symbol to a whole device on data and check devices, one device returning
                           garbage on every line of every rank of subchannel 7, and two failed devices. Every
                           single-device fault must return corrected data and the two devices poison, and the record
                           counts (demand scrubs included) and the scrub counters must match the model. The bucket
                           threshold is 0xFFFF, because the scrubs lag the parallel reads and the moment of marking
                           would decide which reads still start a scrub
random                     All hosts with mixed traffic, backpressure on every channel, a device fault, AXI error
                           lines, decode misses, random response credits and APB accesses
reset                      ``rst_ni`` in mid-traffic, twice, with requests and an APB access waiting for the first
                           cycle after reset
withhold                   Host 0 withholds its response credits, and the other seven are measured against a run
                           where host 0 behaves. A loss above 10% fails
silent_wr                  Hosts 4 to 7 send full writes on every subchannel, each in about every other cycle,
                           with a 10 to 40-cycle memory. Hosts 0 to 3 join 4,000 cycles after the partition load
                           and never give a response credit. The active hosts' responses per cycle over cycles
                           6,000 to 9,000 must be at least 90% of those over cycles 1,000 to 4,000, and the held
                           responses are checked once the silent hosts give their credits. The contexts each host
                           holds per subchannel are reported, counted as its commands on the port less its
                           answered requests
silent_rd                  The same with reads
silent_mix                 The same with two reads in three for hosts 4 to 7, while the silent hosts send full
                           writes
silent_three               silent_wr with hosts 0 to 2 silent and hosts 3 to 7 active
silent_rd_busy             silent_rd with an 80-cycle memory for reads and writes, no jitter, and every host issuing
                           in every cycle it holds a request credit
silent_wr_busy             The same with full writes
silent_three_rd_busy       silent_rd_busy with hosts 0 to 2 silent and hosts 3 to 7 active
silent_three_wr_busy       silent_wr_busy with hosts 0 to 2 silent and hosts 3 to 7 active
silent_one_rd_busy         silent_rd_busy with the four silent hosts' reads all on one subchannel drawn from the
                           seed. A silent host's command on any other subchannel fails the test
silent_one_wr_busy         The same with full writes
silent_mix_busy            silent_rd_busy with two reads in three and full writes for silent and active hosts alike
silent_ptl_rd_busy         silent_rd_busy with the silent hosts sending only partial writes
silent_ptl_wr_busy         silent_wr_busy with the silent hosts sending only partial writes
silent_seven_rd_busy       silent_rd_busy with hosts 0 to 6 silent and host 7 active. One host alone runs at its
                           port's limit of one response a cycle
silent_seven_wr_busy       The same with full writes
silent_first_wr_busy       silent_wr_busy with host 0 silent, hosts 1 to 7 active, and the silent host giving
                           response credits until the block holds 32 before it starts, then none. Runs on seeds
                           122 and 130
silent_first_four_wr_busy  The same with hosts 0 to 3 silent
silent_first_three_wr_busy silent_first_wr_busy with hosts 0 to 2 silent and hosts 3 to 7 active
silent_first_four_rd_busy  silent_first_four_wr_busy with reads for every host
silent_late_four_wr_busy   silent_wr_busy with hosts 0 to 3 taking their responses for 1,000 cycles after they
                           start and then giving no response credit
silent_late_four_rd_busy   silent_late_four_wr_busy with reads for every host
silent_late_four_mix_busy  silent_late_four_wr_busy with two reads in three and full writes for every host
silent_late_seven_wr_busy  silent_late_four_wr_busy with hosts 0 to 6 taking their responses and then none, and
                           host 7 the only active host, measured against its own rate while hosts 0 to 6 are
                           idle
silent_late_seven_rd_busy  The same with reads. Runs on seeds 131 and 143
silent_fill_four_rd_busy   silent_first_four_rd_busy with a fill phase. When hosts 0 to 3 start, hosts 4 to 7
                           pause for 400 cycles and every command in that time gets a 600-cycle memory, so hosts 0
                           to 3 take as many tracker entries as they can while the block still holds their
                           credits. Each must hold at least 128 requests when its last credit is spent, or the
                           stimulus is too weak and the test fails. Fails (known issue)
silent_fill_four_mix_busy  The same with two reads in three and full writes for every host
ctx_cap_max                ``CTX_CAP`` at 0x007F00FF and every host on subchannels 0 and 1 (three reads in four,
                           the rest full writes, a 20 to 60-cycle memory) for 12,000 cycles, a drain, and 4,000
                           more cycles. After each round one host (host 0, then host 7) sends 90 reads and then 45
                           full writes to each of the two subchannels behind a 400-cycle memory. Each subchannel
                           must show exactly 60 reads and 28 writes open at once, so a lost context fails
ctx_cap_all                The same with ``CTX_CAP`` at 0x00380078, the contexts left for host traffic
ctx_held                   ``CTX_CAP`` at 0x007F00FF and the other hosts idle. One host and one subchannel are
                           drawn from the seed. That subchannel's memory answers in 800 cycles and the next one's
                           in 20. While the block holds 32 of the host's response credits, the host sends one
                           share of reads (60) and 2 more, and exactly 60 must be issued with none answered. 32
                           reads of the next subchannel then spend the credits and close the host, and 8 more
                           reads queue behind them. Once every line is back, the host must hold 60 read contexts
                           with every line returned and none sent, which fills its ready list, and having more
                           than its 32 reserved tracker entries it must have taken none of the 8. Four single
                           credits must each give one response and start no command later than 40 cycles after
                           it. The credits are then given and all 102 responses are checked. No more than the
                           share may be held in any cycle 20 or more cycles after a response. The same follows
                           with full writes (28 and 2 more, which fill the completion queue, and with 30 entries
                           exactly 2 of the 8 queued writes must be taken), and both rounds run again to show
                           that no context was lost
throughput                 All hosts, random 64 B traffic at 2:1 read:write, 80-cycle read latency, 20,000 cycles
                           after 3,000 of warm-up
latency                    Unloaded reads from one host, memory time removed
proto_tag                  A request with a tag in use
proto_opcode               A request with an illegal opcode
proto_mask                 ``HF_OP_WR`` without a full mask or ``HF_OP_WR_PTL`` with a zero mask
proto_credit               A request without a credit, while the host's reads back up behind a stalled subchannel
proto_rsp_credit           One response credit above ``RspCreditMax``
apb                        Random APB reads and writes under traffic, half of them to mapped registers, each checked
                           by the register model
reg_map                    Every register of the header read right after reset, before any request, where every
                           status register must hold the reset value of the register table, then read again under
                           light traffic, written with random data, read back, restored and committed, with writes
                           to read-only registers and unmapped and misaligned addresses
reg_commit                 A second decoder map (half of each window at 256 B, half in a second window) committed
                           under full random traffic, and the default map committed back
reg_reset                  ``rst_ni`` asserted in the setup phase and in the access phase of an APB write under
                           traffic, with APB accesses queued for the first cycle after the release
inject                     Injection into a data device and a check device on every matching write, full and
                           partial, with unmatched writes beside them, a memory fault that makes injected lines
                           uncorrectable (the data-device lines are stored again after their first reads), and a
                           once-injection with ``INJ_STATUS``. The line counters must match the model's records,
                           which leave out demand scrubs, with no demand record dropped
inject_poison              Injection into device 3 on full and partial writes, read back corrected, stored again the
                           same way (the demand scrubs rewrote the lines clean), then read over a memory fault on
                           device 8 of the same rank. Every first read must be corrected and every second read
                           uncorrectable and poisoned
timeout                    Checked random traffic of hosts 1 to 7, then every host withholds its response credits
                           past the timeout (40 requests of host 0 and 8 of each other host). Every held request
                           must end with ``HF_ST_TIMEOUT``, and the tags are reused at once. The stall watchdog is
                           stretched over the hold
fw_timeout_early           A violation, then reads of one host behind a subchannel whose AR port is held until a read
                           stays in the ingress queue, then a violation behind it at a timeout prescale and tick
                           limit of 1. That violation must time out while its request credit is still out, and the
                           event queue must hold the violations before and after the stall and nothing for it
fw_timeout_late            Eight violations of one host at a tick limit of 64 while the host holds its response
                           credits, each sent 20 cycles after the request credit of the one before came back. The
                           port keeps the first error responses, and at least one violation must time out after it
                           left the ingress queue. The first one that times out met an empty path, so the firewall
                           checked it before its timeout and its event is required. The event queue is compared in
                           order
wr_timeout_order           A full write held at a stalled AW port times out, and its timeout response is released
                           only after a second full write of the host to the same line was accepted. The model must
                           still know the line, and reads and a partial write after the port is released must see
                           the second write
corr_latency               Forty unloaded reads from host 0 over every subchannel, first clean and then with one
                           device of the line's rank garbled (each device in turn). The cycles added by correction,
                           memory time excluded, must be at most 48
throughput_dead            The throughput test with one device garbled in rank 0 of every subchannel, so that a
                           quarter of all reads need correction
random_all                 Every mechanism of the build at once under random traffic (see Random test of every
                           mechanism)
timeout_race               Timeout prescale 16 and 6 ticks. One host's reads, writes and partial writes on half of
                           the subchannels, whose read latency steps from 20 to 370 cycles with a jitter of 60, so
                           responses arrive on both sides of the timeout. Every request must end with one response,
                           its data as the model predicts or ``HF_ST_TIMEOUT``, and at least two steps must see
                           both. The other hosts run on the other subchannels with fast memory and must never
                           time out
bind_err_race              Six extents of host 7 released and added back to host 7 while its reads, writes and
                           partial writes to them run on a slow subchannel at the timeout of timeout_race. Every
                           response must be the model's data, a refusal the release allows or ``HF_ST_TIMEOUT``,
                           with both refusals and timeouts seen (default build)
========================== =========================================================================================

``silent_probe`` is not in the test list. It runs the silent tests' traffic
with ``+silent_mode=first`` (the silent hosts give response credits until the
block holds 32, then none), ``late`` (they take their responses for 1,000
cycles, then give none) or ``trickle`` (one credit every
``+silent_period`` cycles), ``+silent_hosts=N`` and ``+silent_read=P``
(percent of reads of every host), and reports the active hosts' loss. With
seed 130, writers, readers and two-to-one mixes lost at most 4.0% beside one
or four hosts of the first or the late mode, and at most 1.7% beside one host
that gives a credit every 8 cycles. Four hosts that give a credit every 16
cycles cost writers 5.2% and readers 12.9%, and every 4 cycles 59.1% and
34.1% (see the known issues in the README). The ``silent_first_*``,
``silent_late_*`` and ``silent_fill_*`` tests are such cases in the list.

In those tests the block must hold 32 response credits of each first-mode
host when it starts. The outstanding requests of every host that stops giving
credits are reported in the first cycle in which the block holds none of its
credits, and the summary line gives both rates and the loss. Note that the
check compares the active hosts' total, so one active host can lose more than
10% while the test passes.

Containment tests
~~~~~~~~~~~~~~~~~

Every containment test runs under traffic of the other hosts and checks the
retirement time of each port reset against 2,048 cycles. Drain mode and the
QoS classes are written to ``HOST_CTRL`` and committed. In every protocol
test the chosen host must turn fatal within 64 cycles and then get no credit
and no response, while the other hosts keep running and finish all their
requests. proto_late_fatal and tag_reuse_edge also require ``host_fatal_o``
from exactly two cycles after the bad beat.

================= ============================================================================================
Test              Stimulus and checks
================= ============================================================================================
port_reset        Three port resets of different hosts under random traffic: the input held for 300 cycles,
                  for one cycle, and until done
rst_first         ``rst_ni`` in mid-traffic, twice. An ID read has its setup phase in the first cycle after
                  release and must end in its first access phase returning ``0x48465043``, and every host
                  sends a request in the cycle of its first credit
prst_abort        Every port in turn reset in abort mode under random traffic, with a request in the cycle of
                  the first credit and progress of the other hosts during the reset, then one more reset of a
                  port that has stopped its traffic and holds no entry
prst_drain        The same in drain mode
prst_pulse        A 20-cycle pulse on the reset input with slow memory, then every tag that was outstanding
                  reused at once, twice
prst_reg          A reset requested through ``HOST_CTRL`` and cleared before it is done, then every old tag
                  reused
prst_rmw_abort    Partial writes in flight to lines with a correctable error and to clean lines at a port
                  reset in abort mode. The lines are read, merged and read again after the reset, and read
                  once more with the faults removed, so a merge of uncorrected data shows
prst_rmw_drain    The same in drain mode
prst_rmw_fatal    The same with the port turned fatal by an illegal opcode before its reset
prst_rmw_degraded Partial writes in flight on a rank with a failed device, half of the lines with a second
                  device's error that only the erasure decode corrects, at a port reset in abort mode, in
                  drain mode and from the fatal state in turn. After each reset the port reads, merges and
                  reads the lines again, and in the default build the extent then moves to another host,
                  which does the same
fatal_*           ``fatal_tag``, ``fatal_opcode``, ``fatal_mask``, ``fatal_credit`` and ``fatal_rsp_credit``:
                  each protocol error of the ``proto_*`` tests under traffic, then a port reset, then 3,000
                  cycles of random traffic on the port with every response checked
prst_target_abort The containment target in abort mode (below)
prst_target_drain The containment target in drain mode
prst_target_low   The containment target in drain mode for the lowest-weight host, with a garbled device in
                  its rank on every subchannel
prst_corrector    A port reset once the host has 200 reads outstanding to lines with a garbled device, with the
                  other hosts issuing in a quarter of the cycles
prst_timing       Three resets by the input: from a running port, while done of the last reset is still high,
                  and from the fatal state. Done and fatal must hold in the cycle after the input rises and be
                  low one cycle later, and done must come at least one cycle before the first fresh credit
prst_edge         Twelve resets of one host, its full write in ``t - 2``, ``t - 1`` or ``t``, by the input and
                  by the register request in turn. Only the write in ``t - 2`` may be stored, no AW may reach
                  the lines of the others, and they read back unwritten at the end. After each reset the
                  first fresh credit carries a request and every credit is back once the port is idle
proto_late_fatal  A clean write, a bad beat and a clean write in three cycles in a row, for a beat without
                  credit (the clean write spends the last credit, and the write after it has none), an
                  illegal opcode, a bad mask of each write kind and the tag of the clean beat. Fatal from
                  exactly two cycles after the bad beat, the clean write before it accepted, no AW to the
                  lines of the bad beat and the write after it, which read back unwritten after the reset
tag_reuse_edge    Forty-eight tags reused in the cycle their read, write or partial write response appears,
                  half on the same line, and four reused at a timeout response while the old command waits
                  at a stalled AXI port. The late answers of the stalled commands must not reach the new
                  requests. Then twice a response credit in cycle ``c`` and a write reusing the tag in
                  ``c + 1``, one cycle before its response can appear: fatal from ``c + 3``, no AW to the
                  write's line, and the other hosts keep running
================= ============================================================================================

The target tests run the traffic of the throughput test twice from ``rst_ni``
with the same seeds, once without and once with a port reset after 3,000
cycles of warm-up, with the input held until done. The retirement time is
taken from the request to ``host_port_rst_done_o``. The other seven hosts'
responses in that window are compared with the same window of the run without
the reset, and a drop above 10% fails. The partial-write tests cover lines
with a correctable error only, because a degraded rank needs a device marked
failed by the error manager. In ``prst_corrector`` and ``prst_target_low``
the garbled lines pass through the corrector, so its queue is part of the
retirement. ``prst_corrector`` sends only reads that need correction, but how
many of them wait at the corrector at the moment of the reset is not measured.

In the withhold run every host issues a request whenever it holds a credit,
and host 0 stops returning response credits after a baseline phase of 6,000
cycles. The responses of hosts 1 to 7 are compared between the two phases.

The figures below come from the logs of the ``make test-top`` stage of the
CI run of the present RTL, default build, on the seeds of
``dv/tests/top_tests.txt``.

================= ==== ================ ============================= =====================================
Test              Seed Host and mode    Retirement (target 2,048)     Other hosts' responses per cycle,
                                                                      without and with the reset (drop at
                                                                      most 10%)
================= ==== ================ ============================= =====================================
prst_target_abort 39   host 4, abort    144 requests in 177 cycles    6.175 without, 6.232 with (0.9%
                                                                      higher)
prst_target_drain 40   host 3, drain    133 requests in 198 cycles    6.338 without, 6.470 with (2.1%
                                                                      higher)
prst_target_low   41   host 7, drain,   162 requests in 207 cycles    6.174 without, 6.271 with (1.6%
                       lowest weight                                  higher)
prst_corrector    42   host 3, abort    229 reads in 362 cycles       not measured
================= ==== ================ ============================= =====================================

The port held 229 reads of ``prst_corrector`` when the reset took effect.
The other hosts issue in a quarter of the cycles, because every host holds
only its share of a subchannel's contexts and 300-cycle reads keep them busy,
so with heavier traffic of the others the port stops short of 200.

=========================================== ================= ======== =========== ========================
Figure (``withhold``, seed 15)              Target            Baseline Host 0      Host 0 at the end
                                                                       withholding
=========================================== ================= ======== =========== ========================
Responses per cycle of hosts 1 to 7         at most 10% lower 5.803    6.077       250 requests outstanding
Mean read latency of hosts 1 to 7 (cycles)  none set          196.0    165.7
=========================================== ================= ======== =========== ========================

Measured figures
~~~~~~~~~~~~~~~~

These figures come from the logs of the same ``make test-top`` run on the
default build (throughput seed 16, latency seed 17, corr_latency seed 26,
throughput_dead seed 27). The throughput run uses an 80-cycle read latency and
a 20-cycle write response latency with no backpressure. The latency run uses
a 10-cycle memory and subtracts the time from the AR handshake of the host's
own read to its R beat. The read is found by its line and by an ARID below the
scrub range, because a demand scrub of the same line can reach the port before
the host response. corr_latency subtracts each line's clean latency from its
corrected one, memory time excluded in both. corr_latency gives the same
figure on the minimal build, and latency runs on the default build only.

========================================= =============== ============= ======================================
Figure                                    Test            Target        Measured
========================================= =============== ============= ======================================
AXI commands per cycle per port           throughput      at least 0.85 0.891
Unloaded read latency, cycles             latency         at most 20    19 (every read)
Cycles added by correction, unloaded read corr_latency    at most 48    29 (every read)
Commands per cycle per port, dead device  throughput_dead at least 0.85 0.868 (25,900 of 103,238 reads
                                                          (planned 85%) corrected)
========================================= =============== ============= ======================================

Error manager tests
~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tb/hf_tb_tests_err.svh`` reach the error manager only
through the host, APB and MSI ports. Its reference model,
``dv/model/hf_model_err.c``, is called for every read, every read of a partial
write, every write answered with an AXI error and every access refused by the
firewall, at the moment the request is sent. It keeps the device counts, the
buckets, the failed-device table, the line counts of every subchannel (which
leave out AXI read errors and demand scrubs), the poison list and the
expected events, all by the error reporting rules of the interface
specification. Reads of a rank with a failed device are predicted in erasure
mode from the request after the marking on.

The model records in request order, and the design records in the order its
correctors finish. Where the order of records matters (the bucket that
crosses the threshold, the poison list, events compared in order), a test
sends one request at a time and waits 400 cycles after its response, long
enough for the demand scrub that the read may start. Elsewhere the event
queue is matched against the model's events in any order, and the events
that no record matched must equal the overflow record's counts, group by
group and in total. Every test sets ``LEAK_PERIOD`` to zero, so buckets never
leak, and ``SPARE_CTRL`` to zero, so a marked rank stays degraded.

The demand scrub of a read that marks a device can reach the port before the
failed-device table shows the device, so it reads the line in the normal
layout and writes it back, while the model expects no write-back. The tests
that mark a device by its own corrections (dev_fail, dev_refused, ptl_uncorr
and spare_gradual, and spare_bresp and spare_rate through ``mark_device``)
therefore send the access that the model predicts to mark it as a partial
write, whose merge read starts no demand scrub.

A demand scrub's record only enters an uncorrectable or unreadable line in
the poison list, so a corrected read counts once and raises one event whether
its demand scrub runs, is merged or is dropped. Before it compares counts and
events, a test checks the scrubs that the model saw against the scrubber's
counters (``check_scrub_follow``). ``SCRUB_DONE`` must equal the scrub reads,
``SCRUB_WRITTEN`` the scrub write-backs, and ``SCRUB_DROP`` may not exceed
the demand records that no scrub took. Every host read that the model
predicted must have reached the port, and no scrub read may lack a reason.
dev_fail and patrol also require ``SCRUB_DROP`` to be zero, while the storms
of evq_overflow and dev_fault are meant to fill the demand queues. The MSI
monitor runs in every test and fails a message whose valid drops or whose
data changes before ``msi_ready_i``.

============ =================================================================================================
Test         Stimulus and checks
============ =================================================================================================
dev_fail     Device 3 of subchannel 5 rank 1 gets one more bad symbol per line every step under background
             traffic, threshold 40. ``RANK_STATE`` is checked after each step and the events in order. After
             the marking the device is garbled and 0 to 5 further symbol errors are added on device 6. Up to 4
             must be corrected and 5 poisoned. The rank must stay degraded 2,000 cycles later. All device
             counts, line counts and the poison list are checked at the end
dev_refused  Device 9 of subchannel 2 rank 3 is marked, then device 1 of the same rank gets two symbols a line
             until its bucket passes the threshold of 30 and rises further. One ``HF_EV_DEV_REFUSED``, the
             marking unchanged
evq_overflow A storm of 157 events on subchannel 0 (correctable lines, AXI read and write errors), drained, 63
             stored records and the overflow record checked, then five further events stored normally. A
             second storm of 320 correctable reads over every subchannel under background traffic, with the
             overflow record saturated, and normal records again after the drain
msi          ``msi_ready_i`` low while three events arrive and ``MSI_DATA`` changes, pops with and without a
             waiting message, the last pop, an event while ``MSI_CTRL`` is off and a request cancelled by a
             drain. Then 60 rounds of events and pops with ``msi_ready_i`` held low for up to 300 cycles or
             random, each pop judged in the cycle after it against the re-send rule. A message must carry
             ``MSI_DATA`` as committed when it was raised
counts       Correctable lines on two devices, a tie between two devices, uncorrectable lines, a line read
             with an AXI error three times, write errors, and reads, writes and partial writes of host 0
             through a window onto host 1's extents. Then six reads with two bad symbols on device 5 of
             subchannel 2 rank 1 at a threshold of 16, which the device must stay below. The scrubs must match
             the scrubber's counters with none dropped and at least one run. Every ``DEV_CORR``,
             ``DEV_UNCORR``, ``CORR_LINES`` and ``UNCORR_LINES``, every poison entry and one past the last,
             and the events in order
ptl_uncorr   Partial writes to uncorrectable lines in the normal layout, in the degraded layout (failed device
             plus five symbol errors) and to a line read with an AXI error. Each line must read poisoned after
             the errors are removed, and its records must match the model
============ =================================================================================================

``make test-errmgr`` drives ``hf_err_mgr`` alone on seeds 1, 2 and 3 against
a model in ``dv/unit/errmgr/errmgr_model_pkg.sv``, written from the same
rules. A process in the testbench pops the event queue at a programmable rate
and matches every record with the model's events, in order in the directed
tests and in any order where sources race. Counts and poison entries are read
through the indirect read port, two cycles apart as the register block issues
them. The MSI port is checked every cycle against a copy of the re-send rule,
and the sparing port against the model's requests with random backpressure.
Whenever the queue is drained, the events that no popped record matched must
equal the overflow records' counts, group by group and in total (a count of
15, or a total of 255, only bounds the missing events from below). Record
rates in the random tests stay low enough that no input queue fills, because
the model cannot tell which records a full input queue dropped.

=============== ==============================================================================================
Test            Stimulus and checks
=============== ==============================================================================================
reset_access    A record and a count read in the first cycle after reset
counts          Every event kind and field, ties between devices, failed-only corrections, 8,200 back-to-back
                records from one subchannel up to saturation of the counts, 300 back-to-back uncorrectable
                records from one subchannel with no count lost
marking         Bucket crossing and marking, refusal of a second device, ``spare_en`` low, six sparing
                requests queued behind a busy sparing engine, a lowered threshold, uncorrectable lines
leak            Three sweeps of an idle unit and two while failed-only records keep the dispatcher busy,
                checked between sweeps
poison          Repeats of the last line, the same line on another subchannel, filling the list past 256,
                every entry read back
overflow        100 events without pops, the 63 stored ones in order and the overflow record's group counts,
                one saturated, then a normal record after the drain
storm4, storm40 Every source pulses every cycle for 4 and 40 cycles, input queues and the event queue overflow
read_pop        Pops eight cycles after the head is read, under a corrected line every fourth cycle, so
                overflow records reach the head while events are still lost. The head must not change before
                its pop
demand          Demand scrub records beside host, patrol and sparing records. A host read and its demand scrub
                leave a bucket below the threshold, and a patrol record then marks the device. A demand scrub
                of an uncorrectable or unreadable line enters the poison list without an event, a repeat of
                the host read's entry is skipped, and 200 back-to-back demand records lose no event
msi             Enable low with a waiting request, a drain while disabled, 20,000 cycles of random events,
                pops, ``msi_ready_i`` and settings
random          Two runs of 30,000 cycles with every source at random, marking and sparing, checked counts,
                poison list and events
reset_mid       ``rst_ni`` under traffic, then reset_access
=============== ==============================================================================================

Scrubber and sparing unit tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test-scrub`` and ``make test-sparing`` drive ``hf_scrubber`` and
``hf_sparing`` alone, each on seeds 1, 2 and 3, and add the results of the
seeds into one line. ``make test-sparing`` runs its testbench on the default
configuration and on a wide one with 16 lines in flight and 16 reserved write
contexts. Each testbench has its own model of the background port of every
subchannel: a random ready that does not depend on valid, sequences that
finish after a random latency in any order, one completion a cycle, and
random outcomes. The expected behaviour comes from the Scrubbing and Sparing
sections of the interface specification.

The scrubber model keeps the demand queue of every subchannel and the next
patrol line. Each request that the scrubber loads must be the head of the
model's queue, or the next patrol line when the queue is empty, and must
carry the demand flag exactly when it comes from the queue. At the end of
each test the port is drained and the four counters and ``SCRUB_POS`` are
compared with the model.

================= ============================================================================================
Test              Stimulus and checks
================= ============================================================================================
patrol rate       Intervals 10, 1, 0 and 97 at a port that is always ready, patrol reads per window within one
                  of cycles / interval
slow port         Ready 20% at an interval of 3, no more patrol reads than the interval allows
demand storm      Records on 70% of cycles at a port ready 15%, drops counted
demand only       Patrol off, records of three hot lines, repeats merged
patrol on and off ``scrub_en`` and the interval changed every 400 cycles under demand traffic
full queue        Port never ready, register and queue filled with nine lines, then repeats of the last queued
                  line (merged), a new line, an older queued line and the line in the register (dropped),
                  ``SCRUB_DROP`` compared after every record
patrol start      Reset with ``scrub_en`` set, then ``scrub_en`` cleared in the middle of an interval and set
                  again, possibly with a new interval, in five rounds with intervals from 1 to 97. The first
                  patrol request must appear one interval plus one cycle (the request register) after
                  ``rst_ni`` rises or ``scrub_en`` is set
reset             ``rst_ni`` in mid-traffic, every output cleared, traffic again
================= ============================================================================================

The sparing model keeps the stored layout of every line and the lock of every
sequence. Like the scheduler, its port takes a request only while fewer than
``WrCtxRsv`` write contexts are held, frees a context at its unlock, and parks
a sequence whose line is locked. In every cycle the testbench checks that the
watermark never falls and passes only lines stored spared with an OKAY
write-back, that the window bits equal the ones it computes from the watermark
and the published lines, and that a new window bit belongs to a line whose
lock is still held. It also checks that every unlocked line near the window
reads in the layout it is stored in, and that the last lock of a line is
released only once the rank state of the cycle before reads the line in its
stored layout. Every request must lie between the watermark and the limit and
inside the window, no line may be issued twice while in flight, and no
published line may be read again. The watermark and the window of a rank that
is not running must not change, and the busy flag and the start handshake must
follow the running rank.

At the end of a rank every line below the limit must be stored spared, the
line at the limit untouched, no lock held, one ``HF_EV_SPARE_ERR`` raised per
error response and one ``HF_EV_SPARE_DONE``. When a rank stops, the testbench
checks one ``HF_EV_SPARE_STOP`` naming the first line that used up its tries,
that line failed exactly ``spare_retry`` + 1 times, and no request taken after
the stop other than the one already presented. Once the stop event is out, no
lock, write context or sequence may be left, the watermark must stand on the
first line of the pass not stored spared, no line at or above the window end
may be stored spared, and the stopped flag must be set. A restart must read
only the unpublished lines from the watermark on, so the lines it issues are
the lines of the range less the published ones, plus one for every error
response. At the end the testbench fails unless the runs met a line
published in the cycle the watermark stepped, a write-back answered OKAY
after a stop and a published line taken as done at a restart.

A progress watchdog ends the run with a failure naming the cycle and the
last handshake seen when nothing has moved at the ports for 9,600 cycles while
work is outstanding. Moving means a request taken, a completion, an unlock, an
event, a start taken or a change of the busy or stopped flags. Work is
outstanding while a job runs, a rank is busy, a sequence of the port model is
open, or a start is presented with ``spare_en`` set. The bound is twice the
slowest sequence of the port model (300 cycles) times the 16 tries that a line
gets at the default ``spare_retry`` of 15, the largest the tests program, and
the testbench fails if a test asks for a slower sequence or more retries. The
longest wait seen on the shipped design is 269 cycles on every seed of both
builds. The waits that the tests make on purpose (``spare_en`` low, a restart
with nothing stopped, the cycles after a pass) have no rank running and no
start that can be taken, so the watchdog is idle there. Each job keeps its
limit of 100,000 cycles as a second bound.

================================ =============================================================================
Test                             Stimulus and checks
================================ =============================================================================
fixed latency                    256 lines, port always ready, 40-cycle sequences, in order. The time must stay
                                 within 200 cycles of 256 times 40 over the lines in flight, and the rate reach
                                 0.25 lines a cycle wherever the window holds more than 10 lines
retry behind published lines     Every 2 x ``SpareInFlight`` lines, a line takes 60 cycles and fails once while
                                 the lines above it finish OKAY after 4 cycles and publish, 8 error responses
                                 in all
random                           600 lines, ready 60%, latency 10 to 120, 5% errors
error storm                      120 lines, 30% errors
slow port                        80 lines, ready 30%, at most 3 sequences open
continue                         The first rank again with a larger limit, only the lines from its watermark
                                 on are issued
limit below the watermark        Done at once, watermark unchanged
limit of one line                Only line 0 issued and spared
second start waits               A second start stays unaccepted until the first rank is done, then runs
stop with a full window          200 lines, 3 retries, fixed latency of 5 cycles. The line in the middle of a
                                 full window always fails, and the lines above it take 300 cycles, so they
                                 complete after the stop decision and publish. The watermark must stop on the
                                 line given up with window bits set above it
stop among random errors         200 lines, lines 73 and 70 always fail, 8 retries, ready 60%, latency 1 to
                                 80, 5% errors elsewhere. The first of the two to use up its tries stops the
                                 rank
restart over published lines     One restart pulse with both ranks stopped and a start waiting from the error
                                 manager. The two ranks run one after the other from their watermarks to line
                                 199 without reading their published lines, then the waiting start runs
nothing to restart               A restart pulse with no rank stopped, nothing starts for 20 cycles
retry limit of zero              Line 0 always fails, the first error stops the rank with the watermark at 0
stop before a lowered limit      60 lines, line 10 always fails, 2 retries, and the lines from 12 to the window
                                 end take 200 cycles, so they publish after the stop decision
restart after lowering the limit One restart pulse for the ranks of the two stops above, with the limit
                                 lowered to line 11. The rank stopped at line 10 must end with its watermark at
                                 12, the spared flag clear and its window bits a subset of the ones published
                                 before, and neither may change in the 50 cycles after the pass
random stop                      300 lines, 1 retry, ready 70%, latency 1 to 60, 15% errors, and line 250
                                 always fails, so the pass stops wherever a line first fails twice
restart after a random stop      The rank of the random stop restarted at 5% errors and run to its end
spare_en low                     A start held for 200 cycles, then a rank that keeps running after
                                 ``spare_en`` drops
reset                            ``rst_ni`` in mid-rank, every output, watermark and window bit cleared, the
                                 rank again from line 0
whole rank                       Watermark forced 200 lines below the end of the rank (sparing 2^30 lines
                                 takes too long), limit all ones, spared flag and a watermark of all ones at
                                 the end
================================ =============================================================================

Scrubber and sparing tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tb/hf_tb_tests_scrub.svh`` run the scrubber and the sparing
engine through the host, APB and AXI ports. The memory model shows the
reference model every AR and every write as it takes them, with its ID, and
the model sorts them by the ID ranges of the interface specification
(Subchannel ports).

* A read with a host ARID must be one of the host reads and partial-write
  merges that the model predicted for the line (on either line of the two
  maps when a commit caught it before its decode). A read with a background
  ARID is reported at once with no host, in the layout the line is stored in,
  so the record's counts, events and poison entry follow the scrubs and
  sparing reads that really happen. It fails the test in a build with neither
  the scrubber nor the sparing engine. It is a demand scrub when a demand
  record of the line is due and sparing cannot own the line, and a patrol or
  sparing read otherwise.
* A write with a host AWID must be the result of the oldest host write or
  merge of the line that has not reached the port yet, except a write that
  the model let go at a commit or a timeout, which may still reach the port
  once and leaves the line unknown. A write with a background AWID must be
  the write-back of the background read open on the line. It stores the
  corrected data re-encoded, or the poison marking after an uncorrectable read
  or an AXI read error (the model keeps the data bytes that a poisoned write
  carried). A sparing write-back also rewrites clean and poisoned lines, in
  the spared layout. Background writes carry the injected pattern when the
  injection matches them. A write-back whose read reached the port before a
  commit that changed the injection may carry the setting from before or
  after the commit, because it may have been encoded before the commit. The
  model keeps the last 16 settings for this. Any other write fails the test.
* A scrub must write back exactly when its read needed a correction outside
  the failed device's group, was uncorrectable or got an AXI read error.
* A host read or merge read of a line must reach the port before a
  background read of the line or after its write-back. A background
  write-back fails the test when a host read of its line reached the port
  after the background read. A host read after a background read that writes
  nothing back is accepted, because the ports show no difference.
* A scrub read takes a demand record due for its line, which a corrected,
  uncorrectable or AXI-error host read leaves unless every correction lay on
  the failed group. Otherwise, once the patrol is on, its line must be above
  every patrol read that reached the port before its AR. A host read whose
  record the model cannot predict (several versions, either placement, a
  fault or map change before its AR) leaves a possible demand record, and so
  does every host read already expected on a line whose contents the model
  lets go. A fault change makes every host read then expected on a line
  stale. The reads of a line can reach the port in any order, so each AR of
  the line takes one stale read until none is left. A read
  whose purpose is decided after its AR takes only a demand record that
  existed at that AR.
* The model marks a device when it takes a host read's record, at the
  request. The design marks it when its error manager takes the record, after
  the read has returned, and never when a port reset removed the read first.
  Until the ports show the marking, a background read of the rank is decoded
  in both the normal and the degraded layout, and its write-back or the lack
  of one decides which record it gave.
* On a rank being spared, a line counts as spared for good once its spared
  write-back is answered OKAY, also when it lies above a limit lowered later.
  A degraded background write of such a line fails the test. While the pass
  runs, reads of the other lines up to the limit are predicted in both
  layouts. Once the testbench has seen the pass stop, every line of the rank
  is predicted in exactly one layout. When the run ends, every line up to the
  limit must have been written back spared, and the count of write-backs
  answered with SLVERR must be the one the test expects.
* The model counts the failed sparing write-backs of each line. The first
  line whose write-back fails ``SPARE_RETRY`` + 1 times is the line given up,
  and a further sparing write-back of any line past that count fails the
  test.
* The model computes ``SPARE_MARK`` and the window bits of ``RANK_STATE`` from
  the sparing write-backs and B responses it saw. While a pass runs, the
  comparison of ``RANK_STATE`` leaves out bits 9 and 10 and the window bits.

The model accepts these freedoms of the interface specification. A demand
record may be dropped when the queue is full or merged into the same line's
queued record. A scrub or sparing pass may land before or after a host write
to the same line, never between. A scrub read may pass a host read of the
same line. Sparing may write a line back ahead of the watermark.

Sparing is enabled after ``rst_ni``, so the tests that are not about sparing
(dev_fault, inject, inject_poison and both passes of the containment target
tests) write ``SPARE_CTRL`` to zero. dev_fault, inject and inject_poison also
set the bucket threshold to 0xFFFF, because the model marks a device before
the design does. corr_latency, inject and inject_poison leave 400 cycles after
every read that needs correction, and the two injection tests check that
``SCRUB_DROP`` stays zero. A monitor on every AXI port counts the reads and
writes of each line and records the cycle of the first OKAY write response.
The sparing tests read ``SPARE_MARK`` every few cycles while a run lasts. It
must never fall, and where the test asks, every line below it must already
have had an OKAY write-back. Sparing events are compared without their
``dev`` and ``info`` fields. A run that ends below the last line of the rank
leaves ``SPARE_MARK`` at the limit plus one with the spared bit clear.

================== ===========================================================================================
Test               Stimulus and checks
================== ===========================================================================================
spare_gradual      Device 3 of subchannel 5 rank 1 gains a bad symbol per line each step under background
                   traffic until its bucket passes 40. With ``SPARE_LIMIT`` 255 the rank is then spared while
                   the device returns garbage, host 2 reads lines above the limit in erasure mode and host 3
                   runs random traffic. The run must end within 60,000 cycles with ``RANK_STATE`` and
                   ``SPARE_MARK`` as predicted and all 256 lines stored spared. Reads of 128 lines in the
                   range must then leave ``CORR_LINES`` unchanged. All counts, the poison list and every event
                   are checked
scrub_race         Sixteen rounds on four hosts: a line with a stored error of one to three symbols is read,
                   which starts a demand scrub, and 0 to 159 cycles later a full or partial write and a read
                   of the line are sent. The stored lines must hold the host's writes at the end. The log
                   gives how often the scrub wrote before the host write
scrub_read_race    Twenty-four rounds on four hosts: a written line gets a stored error of one to three
                   symbols and is read, which starts a demand scrub, and 0 to 159 cycles later two more reads
                   (with a partial write between them on every fourth line) are sent. Every read must return
                   the corrected or merged data, and none may reach the port between the scrub's read and
                   its write-back. At least one read must be sent while a scrub read of its line is open
ptl_uncorr_scrub   Partial writes to 24 lines with two garbled devices stored in memory: after a read (with
                   and without a delay, so the demand scrub races the merge), alone and twice, and once
                   followed by a full write. Every line must read poisoned except the fully written ones, and
                   the stored lines must carry the poison marking. Runs in the minimal build too
spare_rate         Device 4 of subchannel 3 rank 0 is marked with 8 bad symbols per line and stays bad, and
                   the rank is spared to line 1,023 with 80-cycle reads and 20-cycle writes. ``SPARE_MARK``
                   must never pass a line before its OKAY write-back, and all lines must be stored spared. The
                   rate from the first watermark read and the mean time from AR to OKAY B are printed
storm_dr2          Hosts 1, 2, 3 and 5 read one shared line of subchannel 0 rank 3 at full rate. The line
                   holds a stored two-symbol error, and the demand scrub must write it back with an OKAY
                   response within 3,000 cycles. Marking is off (threshold 65,535) until then. The threshold
                   then drops to 20, device 7 of the rank fails under the storm, and sparing (limit 127, over
                   the line) must end within 40,000 cycles of the marking while the storm goes on
spare_bresp        Subchannel 6 rank 0 is spared to line 95 with write responses reordered (latency jitter of
                   80 cycles) and the first write of line 37 answered with SLVERR. ``SPARE_MARK`` must only
                   grow and never pass a line before its OKAY write-back. Line 37 must be written again, one
                   ``HF_EV_SPARE_ERR`` and one ``HF_EV_SPARE_DONE`` logged, and all 96 lines stored spared and
                   read back correct
spare_stop         Subchannel 2 rank 0 is spared to line 127 with ``SPARE_RETRY`` 5 while device 6 stays dead,
                   and every sparing write-back of line 45, in the middle of a full window, is answered with
                   SLVERR, with 60-cycle writes during the stops. Every host reaches lines 40 to 67 through a
                   decoder window at 256 GB and takes turns on extent 2048: host 0 owns it and writes,
                   partially writes and reads the lines while the window fills and host 1 runs random
                   traffic. The window must be seen stalled at line 45 with every other window line
                   published, and the pass must stop within 40,000 cycles. ``HF_EV_SPARE_STOP`` must name
                   the line, the ``HF_EV_SPARE_ERR`` count must match the model, ``RANK_STATE`` must read
                   bit 9 clear, bit 10 set and the model's window bits, ``SPARE_MARK`` must be the model's,
                   and line 45 must be written back exactly 6 times. While the rank is stopped, hosts 1 to 7
                   each own the extent in turn and write, merge and read the lines, then all eight read them
                   through a share, and ``RANK_STATE`` and ``SPARE_MARK`` must not change. A restart then
                   stops in the same way at line 57 while all eight hosts read lines 45 to 67, and no line
                   published at the first stop may be written again. With both faults lifted, a last
                   restart must finish the range, both failing lines must end with an OKAY write-back, and
                   lines 0 to 135 must read back as the model predicts
spare_stop_open    Subchannel 1 is spared to line 95 with ``SPARE_RETRY`` 3. Line 30 fails every write-back,
                   and the B responses of the sparing write-backs of lines 31, 34 and 36 are held, the one of
                   34 to be answered with an error. While they are held, ``RANK_STATE`` must not show the rank
                   stopped. Once they are answered, 31 and 36 must be published and 34 left degraded without a
                   retry, and ``RANK_STATE``, ``SPARE_MARK`` and the stop event must match the model. Every
                   window line and then the whole range are read, and a restart finishes the range
spare_restart_slow Subchannel 7 is spared to line 191 with ``SPARE_RETRY`` 2 and stopped at line 100. The
                   restart runs with a memory read latency of 300 cycles, a write latency of 400 and a jitter
                   of 200, while the host partially writes and reads the window lines. The watermark may pass
                   only lines answered OKAY, no published line may be written again, and the range and the 8
                   lines above it must read back correct
spare_stop_kept    Subchannel 4 is spared to line 63 with ``SPARE_RETRY`` 6 and 200-cycle writes while device
                   3 stays dead. Every write-back of line 20 fails, and every write of line 22 after its
                   first, OKAY, sparing write-back. Both hosts run traffic on the rank while the pass runs.
                   Line 22 must be written exactly once in the whole test, stay published and read correct in
                   the spared layout after the stop. The restart, with line 20's fault lifted, must finish the
                   range without touching line 22, and no event with code 14 may be raised
patrol             Patrol at an interval of 8 cycles over 48 lines of subchannels 0 to 3 with one to three
                   stored symbol errors, an uncorrectable line and a line read with an AXI error on subchannel
                   4. Every one must be rewritten within 3,512 cycles, no clean line of hosts 0 to 3 may be
                   written, and the first 64 lines of subchannels 0 to 4 must match the model. The scrub
                   counters, a zero drop count in every ``SCRUB_DROP``, all counts, the poison list and the
                   events are checked
bg_ids             Four lines of every subchannel hold one to three stored symbol errors, and the patrol runs
                   at an interval of 8 cycles with no host traffic until all are rewritten. Every AR must
                   carry an ARID of 120 or above and every AW an AWID of 56 or above, and both must occur.
                   Hosts 4 to 7 then run random traffic for 4,000 cycles with the patrol off, and every AR and
                   AW must carry an ID below those
================== ===========================================================================================

In the minimal build, which has neither unit, every test here except
ptl_uncorr_scrub prints that it does not apply and ends, and the run script
reports it as ``SKIP``.

Random test of every mechanism
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``random_all`` (``dv/tb/hf_tb_tests_random.svh``) runs every mechanism of the
build at the same time under random traffic of all eight hosts, with the
scoreboard, the APB checker, the AXI protocol checks, the memory walk at the
end and every assertion of the design on. The main thread takes one random
action every 64 cycles for 30,000 cycles, while a second thread resets ports
and turns them fatal without the APB port. The test then stops the traffic,
waits for the sparing pass to end and checks the spared rank.

============= ================================================================================================
Mechanism     Stimulus
============= ================================================================================================
Traffic       Random reads, full and partial writes, poisoned writes and decode misses from every host, 40% of
              them to the host's hot lines and to probes of the pool extents, with random credits and memory
              backpressure
Device faults Six ranks each carry at most one bad device, whose fault changes under traffic, in turn to one
              to eight bad bytes, stuck, garbage and none. One more rank has two bad devices from the start,
              so its lines are uncorrectable
Stored errors One to three bad symbols stored in a fresh line, which its owner then reads, merges and reads
              again, and in lines ahead of the patrol pointer
AXI errors    Two hot lines answer reads with SLVERR and two answer writes with SLVERR
Injection     Armed and disarmed on one rank, on every matching write, with one to eight bytes of one device
Failed device A device returns garbage and the bucket threshold is committed down to 16 until both the design
              and the model have marked it, then back to 65,535
Sparing       The marked rank is spared up to a limit of 255 to 510 under traffic. ``SPARE_MARK`` is read
              every step and may only grow, every line below it must have had an OKAY write-back, and at the
              end every line up to the limit must be stored spared
Scrubs        Patrol every 8 to 24 cycles from the start, and the demand scrubs of corrected host reads
Port resets   A free port every 200 to 1,000 cycles: an input pulse, an input held up to 300 cycles or until
              done, in the mode committed for the port, and resets requested and cleared through
              ``HOST_CTRL``. Every reset must retire within 2,048 cycles, and the port must send in the cycle
              of its first credit
Fatal errors  A third of the port turns send an illegal opcode, a bad mask, a reused tag or an extra response
              credit, hold the fatal state for 100 to 600 cycles and reset the port
Extents       A random pool extent released under traffic, then added to a random host or shared by two or
              more
Commits       QoS classes and reset modes of every host, leak periods and the thresholds above, and twice a
              run window 0 of some hosts switched between 4 KB and 256 B interleave
Register port Random reads checked by the register model, and pops of the event queue
============= ================================================================================================

The model predicts a read when it is sent and marks a device before the
design does, so the test gives each rank a role that keeps every prediction
exact:

* No rank has a correctable error until the failing device is marked,
  because the low threshold would mark any device that reports one. After
  the marking the threshold is off.
* A rank whose fault changes under traffic carries no other error, so a read
  in flight meets one bad device at most and returns the same data whichever
  fault it meets.
* Stored errors and injection go only to ranks without a device fault, and
  stored errors only to fresh lines that no host writes. The failing rank
  carries only its garbled device and no AXI error line.
* Injection is never armed once, because a once-injection changes the first
  matching write that the block encodes, and the model can only take the
  first one sent.
* A window commit has no other commit within 2,500 cycles before or after
  it, because the host models' map-order check holds for one commit at a
  time.

The device counts, the events, the poison list and the scrub counters are not
compared, because the design records in the order its correctors finish and
the model does not follow background writes through port resets and commits.
At the end the test prints each mechanism with its count and fails if any
mechanism that the build has never ran. On the minimal build the extent
commands, the scrubs and the sparing pass are skipped, and the device is
still marked there and its rank stays degraded. You run one seed with::

    build/top/Vhf_tb_top +test=random_all +seed=81 +verilator+seed+81 +verilator+rand+reset+2

Add ``+trace_subch=S +trace_line=L`` (L in hexadecimal) to print every AR, AW
and B of one line. The table gives the seeds of the latest full ``make
test-top`` of the release RTL, with the processor time of each test run.

======= ======== =================================== =========================================================
Build   Seeds    Result                              Processor time
======= ======== =================================== =========================================================
default 81 to 88 all pass, 192,360 to 267,013 checks 23 to 24 s
minimal 81 to 84 all pass, 202,239 to 228,248 checks 22 to 23 s
======= ======== =================================== =========================================================

In the default runs 8.4% to 11.0% of the reads met a line that the model no
longer knew (after a write in flight at a port reset or a window commit, or a
write answered with an AXI error) and were checked for their status only. The
model accounted for every write and scrub on the ports in every run.

Unit testbenches
----------------

Each unit target builds its testbenches from ``dv/unit`` and runs them on
fixed seeds. Every run ends with a line ``NAME: N passed, M failed``, and
``FAIL_FAST=1`` stops a target at its first failing test or seed. The run
variable selects tests or seeds, for example ``make test-host
HOST_RUNS=host_port:deadbeefcafef00d``.

===================== ==================================== ===================================================
Target                Testbenches                          Run variable and runs
===================== ==================================== ===================================================
``make test-prim``    ``dv/unit/prim``                     ``PRIM_RUNS``: prim_fifo, prim_arb, prim_ffs,
                                                           prim_ram, prim_gf
``make test-ecc``     ``dv/unit/ecc``                      ``ECC_RUNS``: enc, check
``make test-rs``      ``dv/unit/rs/rs_test.c``             the C codec against the three vector files
``make test-host``    ``dv/unit/host``                     ``HOST_RUNS``: addr_decode, host_port (with seeds),
                                                           firewall, pool_map
``make test-tracker`` ``dv/unit/tracker``                  ``TRACKER_RUNS``: alloc, wbuf, bank, snap, reset,
                                                           burst
                                                           (``make test-tracker-small`` at a small size)
``make test-sched``   ``dv/unit/sched/tb_hf_sched.sv``     all
``make test-subch``   ``dv/unit/sched/tb_hf_subch.sv``     all
``make test-retpath`` ``dv/unit/retpath``                  ``RETPATH_RUNS``: rdbuf, rmw, rsp_switch
``make test-corr``    ``dv/unit/corrector``                ``CORR_RUNS``: main, rate_normal, rate_erasure
``make test-aes``     ``dv/unit/crypto``                   seed 3, after the C model's known answers
``make test-xts-wr``  ``dv/unit/xts/tb_hf_xts_wr.sv``      seed 7
``make test-keys``    ``dv/unit/keys``                     seed 5, key store and key manager
``make test-errmgr``  ``dv/unit/errmgr``                   ``ERRMGR_RUNS``: seeds 1, 2, 3
``make test-scrub``   ``dv/unit/scrub``                    ``SCRUB_RUNS``: seeds 1, 2, 3
``make test-sparing`` ``dv/unit/sparing``                  ``SPARING_RUNS``: default or wide, a colon and a
                                                           seed
``make test-regs``    ``dv/unit/regs``                     ``REGS_RUNS``: default, minimal
===================== ==================================== ===================================================

``make lint-sched``, ``make lint-retpath``, ``make lint-tracker`` and ``make
lint-errmgr`` lint one unit alone, and most of them also at a reduced size.
They are not part of ``make ci``, which lints the whole design, and this
release records no run of them.

``make test`` runs every unit target and ``make test-top``. The error
manager, scrubber and sparing testbenches are described with their top-level
tests above.

Host port
~~~~~~~~~

``make test-host`` runs ``dv/unit/host/tb_hf_host_port.sv`` on three seeds.
The testbench plays the host, the allocation stage and the response switch,
and checks every response against its own record of each tag. Besides random
traffic with withheld credits, held pipelines and resets, it runs these
directed cases:

* a tag timed out in the ingress queue 1, 2, 3, 32 and 33 times and then
  reused, with the stale answers released before and after the new request
  is bound, so that a wrapped five-bit generation must still never deliver a
  stale answer;
* timeout responses in exactly the cycle that the sweep order gives, and a
  limit of 65,535 ticks at one tick a cycle, which must time out at the
  first visit with an age of 65,280 ticks;
* 40 and 200 timeouts while the host withholds its response credits;
* port resets in both modes, by input and by register, and out of every
  fatal state;
* the input stages: a tag reused one cycle before its response appears (a
  protocol error, fatal two cycles after the beat) and in the cycle of the
  response (accepted), a switch response that reaches the port two cycles,
  one cycle or no cycle before its tag's timeout visit (only the first is
  delivered, the others give way to the timeout response three cycles after
  the visit), an error one cycle before, with and one cycle after the bind
  of its tag, and request beats in the two cycles before a port reset by
  input and by register (the beat in the cycle before the reset starts is
  discarded without a check), and a register port reset requested in the
  timeout visit of a due tag (no response for the tag, and the tag free
  with the next generation after the reset).

Register block
~~~~~~~~~~~~~~

``make test-regs`` runs ``dv/unit/regs/tb_hf_regs.sv`` on ``hf_regs`` alone,
once on each build. It reads the register table from the C header, drives
every status input itself, and compares ``rt_cfg_o`` in every cycle with a
model of the shadow and active words, so a setting that moves before its
commit or a commit that misses a field fails at once. It covers:

* the reset value and read-back of every register, and a check that the
  header's reset values decode to ``hf_default_rt_cfg``;
* writes to read-only registers and to unmapped and misaligned addresses,
  which must be refused and change nothing;
* four rounds of random shadow writes, a write of 0 to ``COMMIT`` that must
  change nothing, and a commit that must move every setting at once;
* the extent command, which must leave once with the committed fields, and
  go clearing itself;
* the sparing restart, which must pulse ``spare_restart`` once in the cycle
  after its commit and clear itself, and never pulse in the minimal build;
* once and repeating injections against ``inj_fired_i``, with ``INJ_STATUS``;
* every status input randomized six times and read back, and 3,000 cycles of
  correction records on all subchannels against the line counters;
* ``EVQ_POP`` pulses, and back-to-back indirect reads against a source that
  answers in the next cycle and drives noise otherwise;
* ``rst_ni`` in the access phase of a write and in the setup phase of a read,
  with an access in the first cycle after each release.

In the minimal build every register of a left-out unit must be refused with
zero data and no effect on ``rt_cfg_o``.

Scheduler
~~~~~~~~~

``make test-sched`` runs ``dv/unit/sched/tb_hf_sched.sv`` on one ``hf_sched``
of the default build, and then on a small build of two hosts with 16 read and
8 write contexts, 4 and 2 of them kept back, and reset caps of 4 and 2
(``HF_SCHED_SMALL``). The small build's counts are narrower than the
``CTX_CAP`` fields, so it checks that every cap value follows its rule. The
testbench plays the host queues, the write buffer,
the merge unit, the return path that frees contexts and an AXI port with
random ready signals and out-of-order answers. It follows every context from
its record to its free, and in every cycle it checks:

* the line order of every command against the contexts that still match its
  line, and WDATA and WUSER of every write against its own RS encoder;
* the contexts of each host against ``rd_ctx_cap`` and ``wr_ctx_cap``, and
  the contexts of all hosts together against the contexts left for host
  traffic (120 read and 56 write in the default build);
* at every allocation, that the host share allowed the host that context;
* that no host holds more than its maximum (60 read or 28 write contexts in
  the default build), and that the free contexts of each kind are never fewer than those that the hosts can
  still claim as kept.

The testbench computes the share itself, per kind, with L the host part of
the table and N hosts. Each host keeps K = (L + N) / (2N) contexts, rounded
down, which is 8 read and 4 write contexts in the default build and 3 and 2
in the small build. A host that holds h
contexts claims K - h of them while h is below K. Within its cap and the host
part, a host may take one more context if it holds fewer than K, or if it is
open, holds fewer than its maximum M and more are free than the other hosts
claim, where M is the larger of K and the smaller of (L + 1) / 2 and L - (N -
1)K. The testbench drives the open flag of every host and checks each
allocation against the flag of three cycles before its record, the cycle
whose flag decides it. The testbench also checks that ``hf_pkg`` gives the
same kept counts and the same maximum, to which the return buffer is sized.

The testbench counts a free in the cycle in which it drives the free, which
is never later than the scheduler counts it. A free never turns an allowed
allocation into a refused one, so the share check cannot fail an allocation
that the rule allows. A scenario changes a cap at a falling edge, and an
allocation is checked against the largest cap of the last four cycles,
because its record can follow a decision made under the cap before the
change.

============= ==================================================================================================
Scenario      Contents
============= ==================================================================================================
random        Reads, writes and partial writes of all eight hosts on 16 lines of normal, degraded, spared and
              partly spared ranks, with a reset in mid-traffic. The queues must take a request within two cycles
              of the end of the reset
dr3           72 reads of four hosts on one line with AXI read latencies of 200 to 260 cycles, then writes and
              a partial write of the line. More than 64 reads must match the line at once
dr2           Two hosts read one line at full rate. A write and a partial write of two other hosts must reach
              AXI within 400 cycles
withhold      Host 0 takes no responses while host 1 is measured. Host 0 must reach its cap of 32 read or 16
              write contexts, which the share allows beside a second host at its caps
withhold4     Hosts 0 to 3 take no responses while host 4 is measured. Each of them must be stopped by its cap
              or the share in one kind
caps          At the reset caps, withholding hosts arrive one after another (0, 1 and 2 with reads, 4, 5 and 6
              with writes), then hosts 3 and 7 issue 40 requests each and take their responses. Each host and
              the pool peak must match the table below, and hosts 3 and 7 must issue every request
share         As caps, with both caps at the host part of the table (120 and 56), two withholding hosts of each
              kind and 70 requests a host
keep-writes   At the reset caps, hosts 0 to 6 take no responses and get 40 writes each, one host every 500
              cycles, then host 7 sends 40 writes and takes its responses. Each host and the pool peak must
              match the table below, and host 7 must issue all 40
keep-reads    As keep-writes with reads, and ``CTX_CAP`` at its largest (255 read and 127 write contexts)
pending       Hosts 0 and 1 take no responses. Host 0 holds 20 write contexts and parks a write behind a read of
              host 2, which takes a pending place, then host 1 takes write contexts until the share refuses
              host 0. Once the read of host 2 has left the line, a read of host 3 to it must issue within 2,000
              cycles
retire        One host retired in abort mode and one in drain mode under traffic on a few hot lines, run twice.
              A retiring host issues nothing after three cycles but, in drain mode, its writes, its heads are
              removed oldest first, and over both runs a parked head and a head with a pending place are removed
weights       All hosts saturated with two hosts in each QoS class. Each class must get its weight's share of the
              commands within 15% and 0.01
rate8         Eight saturating hosts on random lines, at least 0.95 commands a cycle
rate1         One saturating host, at least 0.90 commands a cycle
inject        Injection armed on each device number from 10 to 15, which matches no write, so
              ``inj_fired_o`` must stay low
wide-caps     Host 0 sends only reads and host 1 only writes, neither taking responses, with the caps one
              above the host part, at 67 and 33, and at their largest. Each host must hold exactly what the
              share leaves a host alone (60 and 28 contexts, 6 and 3 in the small build)
cap-zero      Run once with the read cap and once with the write cap at 0. Host 0 must issue none of 6
              requests of that kind, host 2 none of 2 partial writes (default build), and host 1 all 6
              requests of the other kind within 400 cycles. Raising the cap lets everything issue
cap-lower     Host 0 takes no responses and holds K - 1 write contexts, and its write parks behind a read of
              host 1 and takes a pending place, which holds a second read of host 1. Lowering the write cap to
              K - 1 must free the place within 20 cycles and let the second read issue while the first still
              holds the line. With the cap raised again, the write must take a pending place when it next
              parks, and a third read of host 1 must reach AXI after the write
closed-reads  Caps at the host part. Hosts 0 to 3 are closed, take no responses and send M + 2 reads
              each, and must hold exactly K, also after hosts 4 to 7 arrive open one after another, each of
              which must hold what the model gives it (60, 12, 8 and 8). Once hosts 4 to 7 have finished, the
              closed hosts open one at a time and must reach the model's count, the first more than K (60)
closed-writes The same with full writes (K = 4, open hosts 28, 4, 4 and 4, the first reopened host 28)
owed-closed   Host 0 is closed, takes no completions and sends full writes. It must issue exactly 28 (the
              completions it can be owed) and then hold no write context, while hosts 1 to 7 take 52 of the 56
              host write contexts
owed-open     The same with host 0 open. It fails if a write context stays busy until its completion leaves
============= ==================================================================================================

Write contexts are freed at B, so the cases above that keep a host's write
contexts busy hold back that host's B responses. Taking no completions alone
only fills the host's completion queue.

In random (both builds) and retire (default build) every host is closed and
opened at random, a retiring host always open, and each run must show a
closed host waiting at its kept contexts. The small build runs random,
wide-caps, keep-writes, keep-reads, cap-zero, cap-lower, closed-reads and
closed-writes. The testbench is built with ``--coverage-user`` and the scheduler
cover points of ``dv/cover``, and each build's run must hit
``share_refuses``, ``kept_context_taken``, ``pending_freed_by_limits`` and
``closed_refused``
(see Cover points) in its coverage data, which ``make test-sched`` counts and
prints.

In withhold and withhold4 the measured host must issue at least 80% of the
commands that it issues in a baseline run, in which every host takes its
responses, and its longest wait from queue to AXI may exceed the baseline's by
half plus 50 cycles. The counts of caps, share, keep-writes and keep-reads are
those that the share allows when the hosts arrive in turn and no context is
freed, with the behaving host last.

=========== ================ ====================================== ======================================
Run         Caps             Read contexts per host (pool peak)     Write contexts per host (pool peak)
=========== ================ ====================================== ======================================
caps        32 and 16        32, 32, 16 and 8 (88)                  16, 16, 4 and 4 (40)
share       120 and 56       60, 12 and 8 (80)                      28, 4 and 4 (36)
keep-writes 32 and 16        none                                   16, 16, 4, 4, 4, 4, 4 and 4 (56)
keep-reads  255 and 127      40, 32, 8, 8, 8, 8, 8 and 8 (120)      none
=========== ================ ====================================== ======================================

=========================================== ============================== ==========
Figure (``make test-sched``)                Bound                          Measured
=========================================== ============================== ==========
withhold, host 1 commands in 2,500 cycles   at least 84 (baseline 105)     181
withhold, host 1 longest wait in cycles     at most 720 (baseline 447)     250
withhold4, host 4 commands in 2,500 cycles  at least 51 (baseline 64)      164
withhold4, host 4 longest wait in cycles    at most 927 (baseline 585)     453
pending, host 3 read issued                 within 2,000 cycles            after 4 cycles
=========================================== ============================== ==========

``make test-sched`` passes with 300,962 checks in the default build and
22,061 in the small build. A parked write-class head
enters the pending list only while its cap and the share allow it a context,
and it gives up its place as soon as other hosts' contexts or a lower cap
turn them against it, so that reads of other hosts to its line do not wait
on a host that takes no responses. pending fails without that release, and
keep-writes fails without the kept contexts, where host 7 issues none of its
40 writes. wide-caps fails in the small build when a cap is cut to the width
of the count, where caps of 67 and 33 stop the hosts at 3 read and 1 write
context.

Subchannel
~~~~~~~~~~

``make test-subch`` runs ``dv/unit/sched/tb_hf_subch.sv`` on one ``hf_subch``
with its scheduler, return buffer, corrector and merge unit. The testbench
plays the host queues, the write buffer, the response switch, the scrubber
and the sparing engine, and an AXI memory that stores WDATA and WUSER,
answers out of order, can fail a read or a write once, and can add stuck bits
or a garbage device on every read. Expected data comes from the testbench's
own model of each line and its own RS encoder. Every background write-back is
compared with the line stored just before it, decoded in the expected layout,
so a landed host write that an older write-back overwrote fails at once.

=========== ==================================================================================================
Scenario    Contents
=========== ==================================================================================================
scrub_kinds Scrubs of a clean, a corrected, an uncorrectable, an AXI read error, a poisoned, a
            failed-group-only and a degraded line, and a write-back with an error response. Checks ``written``
            and ``err``, the correction records, the stored lines and later host reads. The corrected,
            uncorrectable and AXI error lines are demand scrubs, and only their records may carry the demand
            flag
spare       24 lines of a rank with a garbage device, spared in order within a window of ``SpareInFlight``
            lines with out-of-order B, one slow line, two error responses and retries, and a watermark that
            moves only over OKAY lines. A host write and read and a scrub meet a line held after its B. No
            command may reach the held line before its unlock, the scrub must end unwritten, and every line
            must be stored and read in the spared layout
race        60 rounds of host writes, partial writes and reads of one host and reads of another to a line with
            stuck bits, with scrubs and sparing requests of the line in between. Reads of the writing host
            must return its last write, reads of the other host a written value, and the line must end with
            the last write
reset       A reset with host and background requests in flight and new requests waiting at the ports, which
            must be taken in the second cycle after the reset
storm       Six hosts keep their queues full of reads of one line while a scrub, then a sparing request of it,
            arrive. No read may reach AXI after the request had 16 cycles to park, and the request must issue
            within 32 cycles of the return of the last earlier read and finish within 350 cycles
no_grant    Host 0 gets no switch grant while it writes. It must write exactly 28 lines with 28 completions
            waiting and no write context busy, and hosts 1 to 7 must write 280 lines within 10% of their time
            without host 0 (after a baseline run). Granted again, host 0 must finish
retire      Host 0 queues reads, writes and partial writes of one line and retires in abort mode while hosts 1
            to 3 run. Every request that reached the subchannel must end in exactly one done mark or one drop
            before its response, the queued ones in drops
=========== ==================================================================================================

================================================= ============ ===============================================
Figure (``make test-subch``)                      Bound        Measured
================================================= ============ ===============================================
Storm, issue after the last earlier read returned 32 cycles    8 and 8
Storm, request taken to completion                350 cycles   112 (scrub), 129 (spare)
Spare, cycles line 5 kept its lock after its B    at least 150 863
================================================= ============ ===============================================

Corrector
~~~~~~~~~

``hf_corrector`` has its own testbench, because its outcomes cannot all be
reached through the top level. ``dv/unit/corrector/tb_hf_corrector.sv``
drives the corrector at its ports, and ``dv/unit/corrector/corr_dpi.c`` builds
every line and predicts every result with the C codec.

Each line starts as a random codeword. The C side places its groups on the
ten physical devices of the layout, corrupts the devices and reads them back
the way the fast check hands the line on. In the spared layout group f is
read from device 9, check bytes 8 to 15 carry a copy of it and the failed
device is not read. A line that the fast check would pass as clean or
poisoned is drawn again, so spared lines always carry at least one further
error. ``hf_rs_correct_line`` in ``dv/model/hf_rs.c`` predicts the corrected
data, the number of changed symbols per physical device and the failed-group
flag. In the spared layout the symbols of group f count against device 9 and
those of group 9 against no device. The flag is set only in an erasure layout
when every changed symbol lies in the erased group. A failed decode returns
the received data, zero counts and a low flag.

The testbench checks every output against this prediction, exactly and in
order by ``out_meta_o``. It also checks that the output is held while
``out_ready_i`` is low, that nothing is lost, and that no output appears
during or after a reset with lines in flight. Lines within the capability
must come back equal to the data sent, which checks the C codec as well.

============ ========= =======================================================================================
Phase        Lines     Stimulus
============ ========= =======================================================================================
vectors      420       ``dv/tests/cases/corr_vectors.txt`` from galois and reedsolo, every layout, decoded,
                       failed and miscorrected
single       20,400    every nonzero value at every one of the 80 positions
device       100,000   each device in turn, 1 to 8 of its symbols or whole-device garbage (one line in eight)
scatter      20,000    1 to 8 symbol errors at random positions
degraded     50,000    every failed device with 0 to 4 further symbol errors
spared       40,000    every failed device with 1 to 4 further symbol errors
saturated    20,000    random layouts and 0 to 16 errors, offered every cycle
paced stalls 20,000    one line every 4 cycles with gaps and ``out_ready_i`` low 30% of the time
stalls       30,000    offered in 40% of cycles, ``out_ready_i`` low 30%
reset        600 cyc.  reset with lines in flight, then 5,000 lines
rate_normal  500,000   two whole devices garbled, normal layout
rate_erasure 500,000   one failed device erased and a second device garbled
============ ========= =======================================================================================

In every phase with ``out_ready_i`` held high (vectors to saturated, and both
rate phases) every line must leave within 48 cycles of its input handshake,
whatever the offered rate. In the phases with output stalls the latency is
only printed. In the two rate phases a line is miscorrected when
``out_uncorr_o`` is low and the data differ from the data sent. The count is
compared with the rate from theory that the C model computes (see Error
correction code, Miscorrection rate), and the phase fails when either Poisson
tail probability of the count is below 1e-6. The number of lines reported
uncorrectable must equal the number the C codec fails.

``make test-corr`` builds ``build/corr/Vtb`` and runs three shards side by
side on seed 5: ``main`` (every phase up to reset), ``rate_normal`` and
``rate_erasure``. Each writes ``build/corr/SHARD.log`` and ends with
``corr_SHARD: N passed, M failed``. The target fails when a shard exits with
an error or its summary line is missing or shows a failure.

========================================== ============= =====================================================
Figure (``make test-corr``)                Target        Measured
========================================== ============= =====================================================
Accept rate, lines offered every cycle     at least 0.25 0.250
Worst latency at one line every 4 cycles   at most 48    29 normal, 22 erasure
Worst latency, lines offered every cycle   at most 48    44
Miscorrections in 500,000, two devices     theory        0 (0.0008 expected)
Miscorrections in 500,000, failed plus one theory        120 (117.9 expected)
========================================== ============= =====================================================

AES pipelines
~~~~~~~~~~~~~

``dv/unit/crypto/tb_hf_aes.sv`` drives one ``hf_aes_enc`` and one
``hf_aes_dec`` (file list ``rtl/crypto/crypto.f``) with a 32-bit
``meta_t`` that tags every block. Every expected block comes from the C model
over DPI-C. The decryptor takes the last round key of a cipher key, which the
model computes. The testbench checks each output in exactly the cycle it is
due, ``AES_LATENCY`` cycles (7) after its input, so a late, early, missing
or extra ``out_valid_o`` fails at once, and compares ``out_block_o`` and
``out_meta_o`` with the model. Inputs carry random noise while
``in_valid_i`` is low.

============== ============ =============================================================================
Phase          Blocks       Stimulus
============== ============ =============================================================================
known answers  260 each     FIPS 197 Appendix B and C.1, then the AES blocks of ``xts_vectors.txt``, back
                            to back
random         20,000 each  a new random key with every block, ``in_valid_i`` high 80% of the cycles
sparse         5,000 each   ``in_valid_i`` high 25% (encryption) and 35% (decryption) of the cycles
back to back   5,000 each   a block in every cycle
round trip     5,000        the encryption output fed to the decryptor in the same cycle with the last
                            round key of its key, which must return the original plaintext
reset          5,000 each   ``rst_ni`` asserted between clock edges with blocks in flight and held three
                            cycles with valid inputs on both pipelines, then traffic from the first cycle
                            after the release
============== ============ =============================================================================

While ``rst_ni`` is low both ``out_valid_o`` must be low, also in the cycle
in which the reset is asserted, and no block in flight or presented during
the reset may appear afterwards. The testbench also checks the model on
every XTS line of ``xts_vectors.txt``, counts every block sent against those
that came out or were dropped by the reset, and stops with an error after
400,000 cycles or when no output arrives for 64 cycles in a phase.

``make test-aes`` first builds ``dv/unit/crypto/aes_model_test.c`` and runs
it as ``make test-aes-model``. That test checks the C model against the known
answers in ``dv/tests/fixtures`` and the generated vectors, and prints one
line for each fixture vector:

================================== ==========================================================================
File                               Contents
================================== ==========================================================================
``fips197_aes128.txt``             FIPS 197 Appendix B and C.1, with the last round key of each cipher key
``fips197_key_expansion.txt``      FIPS 197 Appendix A.1, w[0] to w[43], checked forward and backward
``ieee1619_xts_aes128.txt``        IEEE Std 1619-2007 Annex B, XTS-AES-128 vectors 1 to 9 (whole blocks)
``dv/tests/cases/xts_vectors.txt`` 258 AES-128 blocks and 244 XTS lines from ``scripts/gen_xts_vectors.py``
================================== ==========================================================================

It also expands 2,000 random keys both ways and checks the multiplication by
alpha and the placement of the subchannel in the tweak input.

``make test-aes-model`` then runs ``dv/unit/crypto/enc_model_test.c`` on the
request model, acting as the design on its ports. It runs every key command
refusal, the extent key checks with their ``why``, the counts and the status
words, then writes each IEEE vector whose data unit number is a line of a
subchannel and each XTS line of ``xts_vectors.txt`` through a keyed extent,
and compares the word the model puts on AXI with the known ciphertext and its
check bytes. Directed cases cover a partial write, a corrected keyed read,
key ID 0 reading the ciphertext, a re-add under another key ID, a share read
under the extent's key ID, a poisoned partial write and a reloaded key ID.

On the present RTL of the two pipelines (seven stages) ``make test-aes``
passed on seed 3 with 40,250 blocks encrypted, 40,443 decrypted and 5,186
round trips, in 60 s with ``JOBS=2`` including the build, on a machine shared
with a layout run. The C++ model is built at ``-O0``, because the
pipelines take minutes to compile with optimization.
``make xts-vectors`` regenerates ``xts_vectors.txt`` outside CI. The script
needs the Python package ``cryptography``. It first checks every fixture
against ``cryptography`` and the C model, then draws keys (K1 and K2
different), subchannels, line addresses and lines on a fixed seed, encrypts
them with the XTS mode of ``cryptography`` and stops at the first result of
the C model that differs. IEEE vector 1 has two equal keys, which that XTS
mode refuses, so the script checks the fixtures with an XTS built on the
``cryptography`` AES block by block, and the other eight vectors with both.

XTS write path
~~~~~~~~~~~~~~

``dv/unit/xts/tb_hf_xts_wr.sv`` connects one ``hf_xts_tweak`` and one
``hf_xts_enc`` of ``HF_CFG_DEFAULT`` with a 16-bit tag as ``meta_t``. A key
store in the testbench holds K1 and K2 of every key ID as given, answers a
read in the next cycle and returns random bits in every other cycle. Every
write tweak that leaves the tweak engine enters the encryptor in the same
cycle with a random plaintext. In a cycle without one, the testbench may send
a line of its own, keyed with T0 from the model or of key ID 0 like a scrub
write-back. Every command and line draws its own key ID, 0 included.

Expected values come from the C model over DPI-C: T0 of every keyed write and
read (``hf_model_xts_tweak``) and the ciphertext of every keyed line
(``hf_model_xts_encrypt``). In every cycle the testbench checks:

- each tweak and line output in exactly its cycle (7 and 8 cycles after its
  input), in order, with its tag, key ID, data and retire port
- all ``RdCtx`` ready bits against its own state of the read contexts
- the store reads of the previous cycle, two a cycle on random contexts or on
  contexts whose tweak has just arrived, against the model's T0

The known answers are IEEE Std 1619-2007 vectors 1 and 4 to 9, run at
subchannel 0 with the data unit number as the line address, each under a key
ID of its own. The line holds the first 64 bytes of the plaintext (vector 1
has 32, followed by zeros), and the ciphertext bytes are compared with the
standard's. Vectors 2 and 3 have the data unit number 0x3333333333, which
does not fit the 32-bit line address below subchannel 0, so they are left out.

========================== ====== ====== ====== ====== ====== ==============
Phase                      Cycles Issue  Reads  Key 0  Lines  Resets
========================== ====== ====== ====== ====== ====== ==============
known answers              24     7      0      0      7      none
writes every cycle         6,000  100%   0%     15%    100%   none
mixed with resets          12,000 100%   50%    15%    100%   1 in 1,500
sparse with resets         8,000  40%    50%    25%    40%    1 in 1,000
reads every cycle          6,000  100%   100%   10%    100%   none
key ID 0 only              2,000  100%   50%    100%   100%   none
========================== ====== ====== ====== ====== ====== ==============

Issue is the share of cycles with a command, Reads the share of commands that
are reads, Key 0 the share of key ID 0, and Lines the share of free cycles in
which the testbench sends a line of its own. One cycle in 400 starts an idle
gap of up to 20 cycles. A reset is asserted between clock edges with traffic
in flight and held for 1 to 4 cycles, and the subchannel and every key change
before traffic resumes in the first cycle after the release. While ``rst_ni``
is low no output may be valid and every ready bit must be clear, and nothing
in flight may appear afterwards.

On the first RTL of the two units ``make test-xts-wr`` passed on seed 7 with
346,693 checks: 28,400 commands, 29,466 lines out of the encryptor (23,312
keyed), 11,359 read tweaks stored and 25,076 store reads compared, in 98 s
with ``JOBS=2`` including the build and 20 s for the run.

Coverage
--------

Both top-level builds are compiled with Verilator's line, branch and user
coverage (``--coverage-line --coverage-user --coverage-per-instance``), so the
binaries that ``make test-top`` runs are the ones that are measured. Every
test writes ``NAME.SEED.dat`` beside its log. The testbench and the models
are left out by ``dv/cover/hf_cover.vlt``. Every test ends through ``exit()``
in the reference model, which skips the write at the end of Verilator's
generated main, so the link wraps ``exit()`` (``dv/cover/hf_cover_exit.cpp``)
and the data is written whatever the test's status. The instrumented models
are about a third larger than plain ones, and the long tests take about two
and a half times the processor time. You get the report with::

    make coverage

It builds nothing. ``scripts/coverage_report.py`` merges the data files of
every test of each build with ``verilator_coverage`` into
``build/cover/default.dat`` and ``build/cover/minimal.dat``, counts the line
and branch points of the files under ``rtl/`` and prints a table per file and
build, also written to ``build/cover.log``. Verilator marks ``if``, ``else``
and both arms of ``?:`` as branch points, and every block and ``case`` item as
a line point. A point counts as hit when any instance of its module hits it.
The target fails when one of these holds:

* line or branch coverage of either build is below 90% after the exclusions;
* a cover point of the table below is missed in both builds and is not
  listed in ``dv/cover/known_misses.txt`` (a listed miss is printed as
  ``KNOWN`` with its reason), is not built, or a cover point is built that the
  table does not list;
* a test that passed wrote no data file, a data file or the merged file is
  missing or has a line that cannot be parsed, or ``verilator_coverage``
  fails;
* an exclusion matches no point.

A test that crashes writes no data file, and the report goes on without it
only when the test is listed in ``dv/tests/known_issues.txt``.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in the modules of
``dv/cover``, which ``dv/cover/hf_cover_bind.sv`` and, for the scheduler,
``dv/cover/hf_cover_bind_sched.sv`` bind into the design units, so no RTL file
carries them. The scheduler unit testbench builds the scheduler's cover points
too. The bind ports connect only to signals of the
unit they are bound into. A cover point is named by its place in the design
with the indices of the design's own generate blocks merged, so a queue that
fills in any subchannel counts once. The response kinds are kept apart per
host (``each_host[h]``). Cover points are counted over both builds together,
because the minimal build runs fewer tests and has no extent manager,
scrubber or sparing engine.

=================================== =================== ======================================================
Cover point                         Bound into          Hit when
=================================== =================== ======================================================
``rsp_read_ok``                     ``hf_pmc_top``      A read response with ``HF_ST_OK`` and no poison, for
                                                        every host
``rsp_read_poison``                 ``hf_pmc_top``      A read response with ``HF_ST_OK`` and poison, for
                                                        every host
``rsp_write_ok``                    ``hf_pmc_top``      A write completion with ``HF_ST_OK``, for every host
``rsp_decode_err``                  ``hf_pmc_top``      ``HF_ST_DECODE_ERR``, for every host
``rsp_perm_err``                    ``hf_pmc_top``      ``HF_ST_PERM_ERR``, for every host
``rsp_timeout``                     ``hf_pmc_top``      ``HF_ST_TIMEOUT``, for every host
``rsp_mem_err``                     ``hf_pmc_top``      A write completion with ``HF_ST_MEM_ERR``, for every
                                                        host
``req_credits_exhausted``           ``hf_host_port``    The ingress queue is full, so the host has spent every
                                                        request credit
``rsp_credits_exhausted``           ``hf_host_port``    A local response waits while the port holds no
                                                        response credit
``timeout_fired``                   ``hf_host_port``    The sweep times out a tag
``proto_no_credit``                 ``hf_host_port``    A request without a credit
``proto_bad_opcode``                ``hf_host_port``    A request with an illegal opcode
``proto_bad_mask``                  ``hf_host_port``    A request with an illegal mask
``proto_tag_busy``                  ``hf_host_port``    A request with a tag in use
``proto_rsp_credit``                ``hf_host_port``    A response credit above ``RspCreditMax``
``tag_table_full``                  ``hf_host_tags``    All 256 tags are in use
``state_fatal``                     ``hf_host_contain`` The port is in the fatal state
``state_reset_abort``               ``hf_host_contain`` The port retires its work in abort mode
``state_reset_drain``               ``hf_host_contain`` The port retires its work in drain mode
``state_reset_done``                ``hf_host_contain`` Done is signalled and the port waits for the request
                                                        to clear
``normal_to_fatal``                 ``hf_host_contain`` A protocol error turns the port fatal
``reset_to_done``                   ``hf_host_contain`` The last old entry is retired
``done_held``                       ``hf_host_contain`` The request is still high after done
``reset_to_normal``                 ``hf_host_contain`` The port leaves reset
``request_dropped_early``           ``hf_host_contain`` The request clears before the old work is retired
``abort_from_idle``                 ``hf_host_contain`` Abort mode entered with no entry held
``abort_from_busy``                 ``hf_host_contain`` Abort mode entered with entries held
``abort_from_fatal``                ``hf_host_contain`` Abort mode entered from the fatal state
``drain_from_idle``                 ``hf_host_contain`` Drain mode entered with no entry held
``drain_from_busy``                 ``hf_host_contain`` Drain mode entered with entries held
``drain_from_fatal``                ``hf_host_contain`` Drain mode entered from the fatal state
``reset_with_200_entries``          ``hf_host_contain`` A port reset entered while at least 200 requests of
                                                        the port wait for their response
``closed_at_reserved``              ``hf_firewall``     A closed host at or above its reserved tracker entries
                                                        has a request that an offered entry would take
``host_at_max``                     ``hf_tracker``      A host holds 256 entries
``shared_pool_closed``              ``hf_tracker``      The shared part of the pool is closed
``no_offer``                        ``hf_tracker``      No host has an entry on offer
``release_with_entries``            ``hf_trk_snap``     A release snapshot starts with live entries
``release_write_in_flight``         ``hf_trk_snap``     A write held by a release snapshot completes while the
                                                        release drains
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
``slot_published_to_passed``        ``hf_sparing``      The watermark passes a published line
``slot_published_skipped``          ``hf_sparing``      A restart takes a published window line as done
``stop_given_up``                   ``hf_sparing``      A line uses up its tries and the pass stops
``stop_late_okay``                  ``hf_sparing``      A write-back is answered OKAY while the pass stops
``stop_done``                       ``hf_sparing``      A stopping pass has no line open and ends
``window_full``                     ``hf_sparing``      Every line slot is in use
``scrub_waits_for_line``            ``hf_sched_check``  A scrub parks on a busy line
``host_write_waits_for_background`` ``hf_sched_check``  A host write waits for a parked scrub or sparing
                                                        request of its line
``host_write_parks``                ``hf_sched_check``  A host write parks on a busy line
``spare_waits_for_line``            ``hf_sched_check``  A sparing request parks on a busy line
``scrub_yields_to_spare``           ``hf_sched_check``  A scrub ends unwritten at a line that sparing holds
``pending_freed_by_limits``         ``hf_sched_check``  A head gives up its pending place because its host's
                                                        cap or share now keeps it back
``share_refuses``                   ``hf_sched_ctx``    A host's cap allows it a context that the share
                                                        refuses
``kept_context_taken``              ``hf_sched_ctx``    A host below its kept count takes a context while the
                                                        share refuses another host that its cap allows
``closed_refused``                  ``hf_sched_ctx``    A closed host at or above its kept count is refused
                                                        by the share while its cap allows it a context
``owed_full_kept_free``             ``hf_sched_ctx``    A host is owed 28 writes (its completion queue is
                                                        full) while fewer than its kept write contexts are
                                                        busy
``layout_normal``                   ``hf_corrector``    A line is taken in the normal layout
``layout_degraded``                 ``hf_corrector``    A line is taken in the degraded layout
``layout_spared``                   ``hf_corrector``    A line is taken in the spared layout
``out_corrected``                   ``hf_corrector``    A line leaves corrected
``out_failed_only``                 ``hf_corrector``    A line leaves corrected on the failed group alone
``out_uncorrectable``               ``hf_corrector``    A line leaves uncorrectable
``input_full``                      ``hf_corrector``    A line waits at the full corrector
``partial_on_uncorrectable``        ``hf_rmw``          A partial write is merged onto an uncorrectable line
``partial_on_poisoned``             ``hf_rmw``          A partial write is merged onto a poisoned line
``partial_on_corrected``            ``hf_rmw``          A partial write is merged onto a corrected line
``scrub_of_uncorrectable``          ``hf_rmw``          A scrub writes back an uncorrectable line
``queue_full``                      ``hf_err_evq``      The event queue store is full
``overflow_record``                 ``hf_err_evq``      The event queue holds an overflow record
``msi_held``                        ``hf_err_evq``      A message waits for ``msi_ready_i``
``queue_full``                      ``hf_fifo``         Each instance fills, counted as one point over the
                                                        hosts or subchannels
``queue_full``                      ``hf_ingress_fifo`` The ingress queue of a host fills
``queue_full``                      ``hf_err_poison``   The poison list fills
=================================== =================== ======================================================


The five corner cases of the requirements map to these cover points:

====================================================== =======================================================
Corner case                                            Cover points
====================================================== =======================================================
An extent is released with writes in flight            ``release_write_in_flight``
A partial write lands on an uncorrectable line         ``partial_on_uncorrectable``
A scrub write-back races a host write to the same line ``scrub_waits_for_line``,
                                                       ``host_write_waits_for_background``
The event queue overflows in an error storm            ``overflow_record``
A port reset with 200 reads behind the corrector       ``reset_with_200_entries`` together with ``input_full``
====================================================== =======================================================

``reset_with_200_entries`` counts the port's requests whose response has
not come back, not reads at the corrector, because the bind ports see only the unit they are bound into.
The test ``prst_corrector`` places the reads behind the corrector.

The two points of the open gate are hit by the top-level tests of silent
hosts (for example ``silent_rd_busy`` and ``silent_wr_busy``), whose silent
hosts close once the block has spent their response credits. In the
scheduler unit testbench the closed-host scenario reaches the context share
point as well. The host unit tests build no cover points, so the firewall
point is counted at the top level only.

Queues that cannot fill
~~~~~~~~~~~~~~~~~~~~~~~

Three of the queues that carry ``queue_full`` cannot fill by construction.
Their cover points are excluded, and each is replaced by a concurrent
assertion in the unit, so every test checks the argument.

* Write data fetch queue (``u_fetch_fifo`` of ``hf_sched_issue``, asserted by
  ``a_fetch_timing`` and ``a_fetch_count``). Write buffer data returns exactly
  2 cycles after its grant, so at most 2 of the 3 entries are ever in use.
* Merge queue (``u_merge`` of ``hf_rdbuf_release``, asserted by
  ``a_merge_wctx_bound`` and ``a_merge_never_full``). Every merge slot belongs
  to a partial write, scrub or sparing sequence (opcode ``HF_OP_WR_PTL``),
  which holds one write context from its issue until after its write-back has
  left the merge unit. The 64 write contexts bound the 128 entries.
* Order queue (``u_order`` of ``hf_rdbuf_slots``, asserted by
  ``a_order_never_full``). The release waits only for a slot that is in the
  corrector. While a line waits for the corrector's input, nothing behind it
  is written, and once it is taken it returns within the corrector's latency
  (measured under Corrector), because the corrector takes at most
  one line every 4 cycles and its output is never stalled. At most one line
  arrives per cycle, so the queue holds about 50 of its 128 entries at most.

The order queue argument rests on the corrector's latency, which is measured
and asserted (48 cycles) only for a line that enters an empty corrector.
``a_order_never_full`` checks the consequence in every test.

Cover point tests
~~~~~~~~~~~~~~~~~

The short tests in ``dv/tb/hf_tb_tests_cover.svh`` reach cover points that the
other tests miss. They run on the default build, and their responses are
checked against the model like those of every other test.

============ =================================================================================================
Test         Stimulus and checks
============ =================================================================================================
rmw_backup   Twelve partial writes from each of hosts 0 and 1, and reads of hosts 2 and 3, on subchannel 4
             while its AW channel is stopped for 400 cycles. No partial write may complete meanwhile. The
             write-backs fill the merge unit's output queue. After AW is released every line is read, merged
             and read again
spare_patrol Sparing of 384 lines of subchannel 6 rank 0, whose line 37 fails its first sparing write-back,
             with the patrol running every 2 cycles from line 0, so that a patrol scrub may meet a line that
             sparing holds locked. Then a second device of the spared rank flips one symbol, and reads and
             partial writes of spared lines are corrected in the spared layout. The rank, ``SPARE_MARK``, the
             stored lines and the scrub counters are compared with the model, and every patrol read and
             demand scrub must be one that the model can place
spare_merge  Sparing of 64 lines of subchannel 2 rank 0 without the patrol, then partial writes to every
             fourth spared line while a second device of the rank flips one symbol, so the merge reads are
             corrected in the spared layout and start no demand scrub. The lines are read back once the fault
             is gone
============ =================================================================================================

Exclusions
~~~~~~~~~~

Every exclusion is one line of ``dv/cover/exclusions.txt`` with its kind, its
target and its reason. A ``file``, ``line`` or ``branch`` exclusion removes
points of ``rtl/`` from the percentages, and a ``cover`` exclusion removes a
cover point from the hit check. The file holds seven exclusions. Four are the
line and branch points of the macro selection functions in ``hf_ram_1p`` and
``hf_ram_1r1w``, which run only at elaboration to set local parameters. The
other three are the ``queue_full`` points of the queues that cannot fill.

Coverage results
~~~~~~~~~~~~~~~~

``make coverage`` on the data of a full ``make test-top`` of both builds
reported these figures.

================================== ==== ======================================================================
Figure                             Goal Measured
================================== ==== ======================================================================
Line points of ``rtl/``, default   90%  98.4%
Branch points of ``rtl/``, default 90%  98.0%
Line points of ``rtl/``, minimal   90%  98.0%
Branch points of ``rtl/``, minimal 90%  94.8%
Cover points, both builds          all  160 of 169, 6 known misses, 3 excluded
================================== ==== ======================================================================

The known misses, listed with their reasons in
``dv/cover/known_misses.txt``, are:

* ``scrub_yields_to_spare``: no top-level test scrubs a line that sparing
  holds locked. ``spare_patrol`` runs the patrol through a sparing run and met
  no held line on its seed. The subchannel unit test ``spare`` hits it.
* ``queue_full`` of ``u_bg_free`` and ``u_bg_rel`` of ``hf_rdbuf_wrec``, and of
  the error manager's event source queues (``gen_ev``): never seen full, and
  not shown unable to fill.
* ``host_at_max`` of the tracker and ``tag_table_full`` of the host port's tag
  table: a host holds 256 entries only with 256 requests taken whose memory
  accesses have not completed, and 256 busy tags only with 256 requests out.
  Both need an open host, because a closed host has at most 32 requests in
  the block. The ``silent_fill_*`` tests, whose hosts fill the block behind a
  600-cycle memory while it holds their credits, reach about 230 requests
  out. A test that keeps 256 requests of one host behind a slower memory
  would hit them, and none does yet.

The five cover points of the context share and the firewall's
``closed_at_reserved`` are hit at the top level too. Over the top-level tests
of both builds in the CI run, ``share_refuses`` was hit 1,513,183 times,
``kept_context_taken`` 122,475, ``pending_freed_by_limits`` 5,794,
``closed_refused`` 913,598, ``owed_full_kept_free`` 10,990 and
``closed_at_reserved`` 1,565,594.

The return buffer's per-host ready lists fill only when one host holds 60 read
contexts of a subchannel with every line returned and no response sent. A host
takes more than its kept contexts only while it is open, that is while the
block holds a credit of it that no response has taken, so the reads must be
issued before any of them returns and the credits must then be spent
elsewhere. A completion queue fills whenever a host is owed 28 writes of a
subchannel with every B returned, which a host that gives no credits reaches
on its kept write contexts (``owed_full_kept_free``). ``ctx_held`` holds the
share behind an 800-cycle memory and spends the host's 32 credits on reads of
a faster subchannel. At the reset value of ``CTX_CAP`` a host holds at most 32
read and 16 write contexts, and neither list can fill.

Formal proofs
-------------

``make formal`` proves with SymbiYosys, at small sizes, the properties that
simulation misses most easily: same-line order, the layout of a line that
sparing re-encodes, exclusive ownership of extents, tracker entries that are
never allocated twice, the bounded wait of a queue head, one response for
every accepted tag, the time a port reset takes to reach done, and the rule
that a key copy changes only when no access of its key ID is in flight. Each proof
is a harness under ``dv/formal/NAME/`` with its ``NAME.sby``. The harness instantiates the units at a small ``hf_cfg_t``, drives
their inputs from free values under the stated assumptions, follows the
history that a property needs in its own logic, and checks the property with
immediate assertions, which are all that Yosys takes. The RTL is read with
``read_slang -DSYNTHESIS``, so the units' concurrent assertions are left out
of the proofs and checked in Verilator instead.

Every harness starts in reset for one cycle and never resets again. Every
proof is unbounded, by ``abc pdr`` or, for the tag and layout proofs, by
k-induction with ``smtbmc yices``. Each ``.sby`` also has a cover task, run with ``smtbmc
yices`` to the depth given, that must reach every cover statement of the
harness, so that an assumption that blocks the checked cases fails the target.

========= ============================== =================== ======================== ========== =========== ====================
Proof     Property                       Units               Configuration            Engine     Depth       Result
========= ============================== =================== ======================== ========== =========== ====================
order     Same-line order at issue,      ``hf_sched_check``, 2 hosts, 3 read and 3    abc pdr,   unbounded,  proved
          context release                ``hf_sched_ctx``    write contexts (1 of     cover      cover 20
                                                             each reserved), pending  smtbmc
                                                             list of 1, scrub and
                                                             sparing requests
layout    A sparing line is read in the  ``hf_sparing``      1 subchannel, ranks 0    smtbmc     k-induction proved
          layout it was last written in                      and 1, 4 lines in        yices,     at 3, cover
                                                             flight, limits up to 16  cover      20
                                                             lines, retry limit 0 or  smtbmc
                                                             1, 8 write contexts
tracker   No entry allocated twice,      ``hf_tracker``,     2 hosts, 8 entries in 2  abc pdr,   unbounded,  proved
          snapshot held until done       ``hf_trk_snap``     banks, 1 reserved, at    cover      cover 20
                                                             most 4 per host          smtbmc
ownership Exclusive copies, grants only  ``hf_ext_mgr``      2 hosts, 1 subchannel,   abc pdr,   unbounded,  proved
          of free extents, every copy                        table word 0 (16         cover      cover 16
          revoked before a release ends                      extents) kept            smtbmc
progress  A ready head enters the check  ``hf_sched_arb``,   2 hosts, any weights     abc pdr,   unbounded,  proved
          stage within 16 cycles         ``hf_wrr_arb``      fixed per run            cover      cover 24
                                                                                      smtbmc
tags      One response per accepted tag, ``hf_host_port``    2-deep ingress and error smtbmc     k-induction proved
          tag held in the table until                        queue, 2 response        yices,     at 8, cover
          its response                                       credits, full 256-entry  cover      16
                                                             tag table                smtbmc
reset     Done within the retirement     ``hf_host_port``,   2-deep ingress, 4        abc pdr,   unbounded,  proved
          time plus 3 cycles after the   ``hf_host_contain`` tracker entries, full    cover      cover 24
          port enters reset                                  tag table                smtbmc
keys      No key copy write while a      ``hf_key_mgr``,     2 subchannels, 4 key     abc pdr,   unbounded,  proved
          subchannel has a command of    two                 IDs, 2 read and 2 write  cover      cover 40
          that key ID in flight          ``hf_key_store``    contexts                 smtbmc
========= ============================== =================== ======================== ========== =========== ====================

Each proof runs on one core: ``scripts/formal_run.sh`` runs SymbiYosys with
``-j 1`` and outside the make job server, in the one slot that the proof's
make job holds. A proof whose proof and cover task together run past
``FORMAL_TIMEOUT`` (900 s of wall time by default) fails the target, and the
runner first prints the state, processor time and command line of every
process still running and the last lines of the log.
Every proof was proved and every cover statement reached in the latest CI run
of the release tree. The table gives the seconds of proof and cover task
together, from the SymbiYosys logs of that run, where the formal stage shared
the eight-core machine with the other stages. The two right-hand columns were
measured earlier, before the tag table moved into ``hf_host_tags``, with each
proof alone under ``make formal-NAME`` at a load average of up to 12 and
again within one ``make -j2 formal`` at a load average of 25 to 29. The time
on a two-core machine was not measured.

========= ============== ========================= ==========================
Proof     Release CI run Alone, earlier tree       ``make -j2 formal``,
          (wall / proc.) (wall / proc.)            earlier tree
                                                   (wall / proc.)
========= ============== ========================= ==========================
order     8 / 6          26 / 26                   113 / 34
layout    15 / 14        13 / not measured         not measured
tracker   1 / 1          7 / 7                     25 / 7
ownership 14 / 12        33 / 32                   93 / 33
progress  2 / 0          3 / 3                     11 / 2
tags      113 / 99       198 / 161                 486 / 172
reset     48 / 42        108 / 100                 375 / 114
keys      not run        10 / 10 (current tree)    not run
========= ============== ========================= ==========================

Same-line order
~~~~~~~~~~~~~~~

The harness loads the check stage with commands of both hosts, any opcode, on
line 0 or line 1, and with scrub and sparing requests. It follows every read
and write context from its record to the unmatch and the free, and releases
contexts in any order and at any time, as the return path may. The write
contexts of background sequences are unmatched through their own input and can
be marked held at any time while they match, except in the cycle that
unmatches them, because the sparing engine unlocks a line only after the B
response that marked it. The assertions are:

* A read record never meets a write context that still matches its line, nor
  a matching read context of a partial write.
* A write or partial-write record never meets any matching context on its
  line.
* Every record takes an idle context.

The demand bit is free.

Three contexts of each kind are enough for the order proof:

* Every context is compared with the record by the same logic, and a record
  conflicts when any one context conflicts with it. A fault therefore shows
  in a pair of one record and one matching context.
* The pairs are a host command against a context of the same host, of the
  other host or of a background sequence, for each kind of record and
  context. With three contexts of each kind, one of them reserved, both hosts
  can hold a context of either kind at once beside a background sequence, and
  the command issued in the cycle before can be any of them.
* The host part of two contexts gives each host one kept context of a kind
  and lets no host take a second, so a record never meets a context of its
  own host and kind. The comparison does not look at the host, so the same
  pair with the other host's context stands in for it.
* The free search sees an empty table, one free context and a full one. The
  share holds each host to one context of a kind, below its cap of 2, and the
  reserve stops a second background sequence.
* The line is one bit, so a record either matches a context or does not,
  which is all that the comparison distinguishes.

Three contexts leave out states that need more live contexts, such as one
host holding two contexts of a kind or a host at its cap. The logic of each
context does not depend on the table size, so no such state adds a pair, but
the counts, caps and shares at those fill levels are checked only in
simulation, at the built size, by ``a_rd_alloc_ok``, ``a_wr_alloc_ok``,
``a_rd_closed``, ``a_wr_closed`` and ``a_bg_reserve`` of ``hf_sched_ctx`` and
by the scheduler testbench. The open flag of each host is free in every
cycle. With one kept context of each kind no host may take a second, open or
not, so the flag changes nothing in the proof, and the gate it drives is
checked in simulation by ``a_rd_closed`` and ``a_wr_closed``. With
four contexts of each kind a host can hold two beside one of the other host
and a background sequence, but the proof then takes 61 to 480 seconds,
depending on small changes to the harness, against 11 seconds.
The harness follows each context by the index that the check stage records,
so it makes no assumption about where the reserved contexts sit.

The proof assumes the rules of the arbiter: a parked host is not offered, the
command behind a head that did not issue is squashed, and a head is removed
only while its host has no command in the check stage, at most one per cycle.
The background request is offered only while it is not parked, never in two
cycles in a row, and keeps its line and kind until it issues or is dropped.
The unmatch of a context is free in time, so the proof holds for any return
path that unmatches a read once its data is in its slot and a write at its B.
The host queues, the AXI queues and the return path are not part of the
proof. The AXI memory model of the top-level testbench checks the order on the
port in every test.

Sparing layout
~~~~~~~~~~~~~~

The harness ``dv/formal/layout/hf_fv_layout.sv`` stands in for the
subchannel. It takes each sparing request into a free write context,
completes any open context at any time with OKAY or an error, and frees a
context when the engine unlocks it. It watches one line, chosen freely at
reset (rank 0 or 1, lines 0 to 31), and records the layout that line was last
written in, which only an OKAY write-back changes. It computes the layout rule
of the interface specification (section Sparing) from the rank's spared flag,
watermark and window. The assertions are:

* The rule gives the stored layout in every cycle in which the line's lock is
  free, and in the cycle of its release.
* The rule of the cycle before such a cycle already gives the stored layout,
  counting a completion in that cycle. An unlock in the cycle of the OKAY, or
  in the cycle its window bit becomes visible, fails this check.
* The engine never holds more write contexts than the subchannel offers.

The proof is unbounded, by k-induction at depth 3. About 30 helper assertions
make it inductive. They relate the engine's slots, request register,
watermark, window and unlock stages to the harness's contexts and to the
watched line, and they are proved like the other assertions and constrain
nothing. The only assumptions are one reset cycle at the start and the starts
and the watched line on ranks 0 and 1. The enable, limit, retry limit,
restart, start requests, ready and completions are free in every cycle. Every
rule is per line, per slot or per rank, and a pass of 16 lines wraps the 4
slots several times, so a wider window, a longer rank or more ranks repeat the
same cases. At these limits the watermark never reaches the end of a whole
rank, so the spared flag and the saturated watermark are checked only by
``make test-sparing``. The cover task reaches a published and a failed
release, a late OKAY in a stop, an OKAY in the cycle the watermark steps, the
stop and a restart over a published line. You run it alone with ``make
formal-layout``.

Tracker entries
~~~~~~~~~~~~~~~

The hosts take their offers at random. The harness keeps its own live bit and
owner of every entry and watches one entry, chosen freely at the start. The
assertions are:

* A taken offer names an entry in range that is not live.
* Two hosts never take the same entry in one cycle.
* When a snapshot starts while the watched entry is live for one of its hosts
  and its access is not done, ``snap_empty_o`` stays low until the entry is
  marked done or freed.

The proof assumes that a host frees only a live entry of its own, never two
hosts the same entry in one cycle, and that done marks name live entries.
That an entry is freed exactly once is checked in simulation by
``a_free_busy`` and ``a_free_owner`` of ``hf_tracker``.

Extent ownership
~~~~~~~~~~~~~~~~

The harness keeps the permission copies that the firewalls hold for the 16
extents of table word 0, written from the load and the copy writes of the
extent manager exactly as ``hf_pool_map`` forms them. The extent table is
replaced by ``dv/formal/ownership/hf_fv_ram_1p.sv``, which keeps word 0 and
returns a free value for a read of any other word, which covers every content
the other words can hold. The pool map's sweep is replaced by a load of any
words with any owner, which must include word 0 before commands open.
Commands, their extents, owners and share masks, the release timeout and the
drain of the snapshot are free. The assertions are:

* No copy gives an extent read-write while another copy gives it any
  permission.
* No copy holds the unused code ``10``.
* An add or a share writes a permission only to an extent whose copies all
  read none.
* When the completion event of a release names a watched extent, every copy
  of that extent reads none.

The proof assumes that the tracker names holders exactly while its snapshot
is not empty. The pool map's sweep and load data are checked in simulation by
``a_one_owner`` and ``a_write_exclusive`` of ``hf_pool_map``, and the
firewall's revoke of requests between the permission read and the check is
covered by the Murphi pipeline model.

Key-change rule
~~~~~~~~~~~~~~~

The harness connects one ``hf_key_mgr`` to two ``hf_key_store`` instances,
and ORs their ``busy_o`` into the manager's ``key_busy_i``. The RAMs are
replaced by ``dv/formal/keys/hf_fv_ram_1r1w.sv``, which returns a free value
on every read, because no key or slot content reaches the property. Key
commands, staging writes and ``path_busy_i`` are free. The environment
follows these rules:

* The extent count of a key ID changes only while ``path_busy_i`` is set, an
  add or share names a valid key ID, and a release completes only for a key
  ID that an extent holds.
* A keyed command issues only for a key ID that at least one extent holds,
  and the harness keeps its own count per subchannel and key ID, so that a
  command retires at most once and no count passes ``RdCtx + WrCtx``.

When the manager writes the copies of a key ID, the assertions check that
every subchannel's own count, the harness count and ``busy_o`` of that key ID
are zero, and that no subchannel issues a command of it in the same cycle.
The cover task reaches a copy write of a key ID that had a command in flight
while the key command ran. The same rule is ``a_key_change`` of both units
in simulation.

Bounded wait
~~~~~~~~~~~~

The weights of both QoS classes are chosen freely and held for the run. The
queue fronts, park flags, resources, write-backs and the background request
are free. Host 0 is ready while both of its front entries are valid, it is not
parked, its read and write contexts and the AR and write queues have room, and
neither a write-back nor the background request is taken. A ready host 0 must
get a command into the check stage within 16 cycles. Host 1 can hold the grant
for 15 takes at weight 15 and the check stage register adds one cycle, and the
cover task reaches the 16th cycle, so the bound is exact. A write-back or a
background request outranks the hosts, so the bound counts only cycles in
which neither is taken. The proof assumes that a second front entry is valid
only behind a valid first one and that the background request issues only
from the check stage.

Tag responses
~~~~~~~~~~~~~

The harness drives every input of ``hf_host_port`` freely, so the host may
break the protocol, reuse tags, withhold or overflow response credits and
request port resets in either form, and the timeout settings change at will.
It watches one tag, chosen freely at the start, and follows it as the host
sees it: outstanding from its acceptance until a response with that tag
leaves the port, and dropped when the port sees a reset request. Each copy of
the watched tag that leaves the ingress queue is answered at most once by the
environment (an error, or a bind and then one switch response with the
generation and entry of that bind), and a copy can be dropped at any time. At
most two copies are followed at once. The switch matches only while the port
is open and responds only to a committed match whose response has not yet
arrived. The assertions are:

* A response with the watched tag leaves only while the tag is outstanding,
  so each acceptance is answered at most once.
* While the tag is outstanding and the port is neither retiring nor sending
  its response, the tag is busy in the tag table, so it cannot be lost before
  its response or its timeout.

The tag table stays at its full 256 entries, because the tag width is a
package constant, and the proof is by k-induction at depth 8. The harness
asserts, and so proves, invariants that link the watched tag to the port's
state, read by hierarchical name: the tag is busy only while outstanding,
pending only while busy, and bound only while busy and not pending. It waits
in at most one of the error queue, the timeout wait set and the timeout head,
and does so exactly while pending. The port is never fatal and in reset at
once, and a port in reset holds neither the tag nor an outstanding copy of
it. The cover task reaches a switch response, an error response and a timeout
response of the watched tag, a reset that drops it, and a second acceptance.

Port reset progress
~~~~~~~~~~~~~~~~~~~

The harness again drives every input of ``hf_host_port`` freely, under the
tracker's limit of 4 entries and the switch rules above, and counts the
entries bound to the port and not yet answered. A retirement time N from 0 to
31 is chosen freely at the start. The proof assumes that from N cycles after
the port enters reset (the cycle in which it sees the request, one cycle after
``port_rst_i`` rises) the environment holds no entry and no committed match of
the port, binds and matches nothing, and keeps the pipeline idle and ready.
The assertions are:

* Done is high once N + IngressDepth + 1 cycles have passed since the port
  entered reset (N + 3 at the proof size).
* Done is high after IngressDepth + 1 consecutive cycles of reset in which the
  environment holds nothing of the port, which is the form that the unit
  assertion ``a_reset_done_lag`` checks in simulation.

The lag is the drain of the ingress queue at one request per cycle and the
cycle in which done is registered. The cover task reaches a port that enters
reset with two entries outside, and the last cycle before each bound with done
still low, so both bounds are exact.

Not proved
~~~~~~~~~~

These parts of the containment properties are checked in simulation only, by
the host models of the top-level testbench and by the containment tests:

* That every busy tag gets its response within the timeout. It rests on the
  timeout sweep, which visits every tag once every 256 cycles while a timeout
  is programmed, and on the host returning response credits.
* That the return path retires the port's entries within a bound. The reset
  proof takes that time as an assumption, and the containment tests measure
  it against the specification's limit of 2,048 cycles.

Assertions in the units
~~~~~~~~~~~~~~~~~~~~~~~

Each proved property is also a concurrent assertion at the end of its unit,
which Verilator checks in every unit and top-level test.

========= ============================ =======================================================================
Proof     Module                       Assertions
========= ============================ =======================================================================
order     ``hf_sched_ctx``             ``a_line_order``, ``a_rd_record_busy``, ``a_wr_record_busy``
order     ``hf_sched_check``           ``a_failed_head_squashed``, ``a_drop_idle``, ``a_drop_onehot``
order     ``hf_sched_arb``             ``a_take_not_parked``
tracker   ``hf_tracker``               ``a_offer_free``, ``a_no_double_offer``, ``a_free_busy``,
                                       ``a_free_owner``
tracker   ``hf_trk_snap``              ``a_member_held``, ``a_snap_held``
ownership ``hf_pool_map``              ``a_one_owner``, ``a_write_exclusive``
ownership ``hf_ext_mgr``               ``a_grant_only_free``, ``a_revoke_clears``, ``a_release_order``,
                                       ``a_free_after_drain``
progress  ``hf_sched_arb``             ``a_head_wait``
tags      ``hf_host_port``             ``a_rsp_open``, ``a_open_held``
reset     ``hf_host_port``             ``a_reset_done_lag``
========= ============================ =======================================================================

``a_head_wait`` applies the bound to every host at the built size as
(NumHosts - 1) x 15 + 1 cycles, 106 at eight hosts, and only the two-host
bound is proved. ``a_rsp_open`` and ``a_open_held`` follow every tag, not one.
``a_reset_done_lag`` uses IngressDepth + 1 cycles, 17 at the built size, and
only the lag at an ingress depth of 2 is proved. The unit and top-level
tests pass with all three, but how often a test holds a port reset settled
long enough for ``a_reset_done_lag`` to fire was not measured.

Running the proofs
~~~~~~~~~~~~~~~~~~

You run every proof with ``make formal`` and one with ``make formal-NAME``.
The proofs are independent, so ``make -j2 formal`` runs two at a time. Each
proof writes ``build/formal/NAME.log`` and its SymbiYosys folders
``build/formal/NAME_prove`` and ``build/formal/NAME_cover``, and prints one
line with its verdict (``proved``, ``failed``, ``timed out`` or ``error``) and
its time. A failed proof also prints the assertion and the path of its
counterexample trace. The target fails unless every proof is proved and every
cover statement is reached. ``FORMAL_TIMEOUT`` sets the limit of each proof.

Each proof was run once on a copy of the RTL with one fault put in, at the
sizes above, and failed: the check stage without the compare against the
previous command (order), the tracker offering an entry it already offers and a snapshot that
misses entries taken in its own cycle (tracker), an add accepted on an owned
extent and a release that leaves a host read-only (ownership), and the
weighted arbiter granting one take more than the weight (progress). With the
timeout sweep allowed to time out a tag in the cycle of its switch response,
the tag induction failed, and a bounded run to 16 steps found a trace in which
the tag is left pending after its response. With done held back until the
reset request is low, PDR found a trace in which done is still low at the
reset bound. In the sparing engine, an unlock in the cycle the window bit
becomes visible, a window bit set one cycle late, a stop that does not wait
for its issued lines and a restart that issues published lines again each
left the layout proof unproved, and a bounded run without the helper
assertions found the trace of the first three (the fourth only at 2 lines in
flight).

Tag table split
~~~~~~~~~~~~~~~

The host port's 256-entry tag table was moved out of ``hf_host_port`` into
``hf_host_tags``, which the port instantiates as ``u_tags``. An eqy proof shows
that the move changed no behaviour, latency or port of ``hf_host_port``. It
compares the port of commit 1238a81, the last one before the split, with the
port of commit 49dd745, the last one before the next change of the port, at
the default configuration and at the layout build's configuration
(``HF_PNR_CFG``). You run both proofs with ``make eqv-host-tags``, which is
not part of CI. The target unpacks both trees with ``git archive`` into
``build/eqv/host_tags``, or proves the tree that ``EQV_HOST_TAGS_GATE`` names
instead, and prints one verdict per proof. A proof that runs past
``EQV_TIMEOUT`` (1,800 s) fails.

That next change reads the write flag of a timed-out tag from the tag staged
for the output, where the port had stored the flag of the picked tag with it.
The flag is written only when its tag is accepted, and the tag stays busy
until its timeout response leaves, so both give the same response. No net
match can follow such a sequential change, so the proof does not cover it.
The host port tests, which check the kind of every response, and
``a_timeout_head_kind``, which compares the flag with the host's view in
every cycle that a timed-out tag is staged, check it.

Both designs are read with ``-DSYNTHESIS`` and flattened. Every net of the
earlier port is matched to the net of the same name in the new one or, where
there is none, to that name under ``u_tags``. Every flop, the two memories
held in flops (the timeout stamps and the local response queue) and the ten
RAM macros of the ingress queue, which stay black boxes, thus have exactly one
partner. eqy then proves the logic between these matched points equal with
its sat strategy at depth 5. The flops' reset values are part of that logic,
so both ports leave a reset with ``rst_ni`` in the same state and give the
same outputs in every later cycle. The memories and macros are not reset, and
the proof takes their contents to be equal in both designs.

============== ========== ========== ======== =============
Configuration  Partitions Result     Wall (s) Processor (s)
============== ========== ========== ======== =============
Default        142        equivalent 100      192
Layout build   142        equivalent 91       173
============== ========== ========== ======== =============

The times are for two eqy jobs on the eight-core machine at a load average
of 3 to 4. No eqy process took more than 0.9 GB.

To show that the flow finds a difference, the proof was run on two copies
with one assignment changed from 0 to 1. A bound flag set on acceptance in
the earlier port failed in the partition ``tag_bound_q``, and a timeout wait
flag in ``hf_host_tags`` failed in ``timeout_wait_q``. A bounded run of a
miter of the first pair from reset (yosys-smtbmc) found the first differing
output in the fifth cycle after reset.

Not proved: the minimal build's configuration, the RAM macros' models, and
the concurrent assertions, which ``-DSYNTHESIS`` leaves out. The proof covers
``hf_host_port`` as a whole only. It says nothing about ``hf_host_tags`` used
on its own, whose ports are new.

Continuous integration
----------------------

CI calls ``.ci/run`` on a clean checkout with an empty home folder. The
script installs make, gcc, g++, Python 3 and ccache from Debian where they are
missing, checks that Verilator, slang, Yosys and eqy are on the path, and
runs::

    make CI_JOBS=$(nproc) ci

``make ci`` runs the stages below side by side under one make job server of
``CI_JOBS`` slots. Every compile joins that job server, and the top-level
test runner, the mutant runner and the eqy proofs take a slot for each
process they run, so a two-core machine runs two compiles or simulations at a
time however many stages are open. The two top-level builds start first
because they are the longest, and the proofs next, so that they are not left
to the end of the run. The mutant stage starts after every unit test
stage has passed and reuses their test binaries instead of running baselines.
The coverage stage starts once both top-level stages have passed.

========================================== ================================================================================================
Stage                                      Contents
========================================== ================================================================================================
``lint-default``, ``lint-minimal``         Verilator ``-Wall`` and slang on one build
``elab-default``, ``elab-minimal``         Yosys elaboration checks on one build
``lint-crypto``, ``elab-crypto``           The same checks on the AES pipelines, the XTS units and the key units, which the block does not hold yet
``test-UNIT``                              One unit's testbenches, every seed
``test-top-default``, ``test-top-minimal`` Instrumented top-level build and every listed test of that build, each writing its coverage data
``coverage``                               The checks of ``make coverage`` on both builds
``formal``                                 Every proof of ``make formal``
``mutants-ci``                             Every mutant row of the CI units, with the equivalence proofs of listed rows
========================================== ================================================================================================

Every stage prints ``stage NAME: started`` when it starts and, when it ends,
whether it passed, its wall and processor time and how far into the run it
ended. Each of its lines is tagged with ``[NAME]``. At the end ``make ci``
prints the stages sorted by time, the processor time of all stages and the
total. It fails when any stage failed or did not run, or when the mutant
stage reports an error row.

The top-level build is long, so it is split and partly compiled without
optimization:

* Verilator writes one C++ file per piece with no grouping, and the generated
  makefile runs under the job server, so each build spreads over every slot.
* The test program is one coroutine that Verilator cannot split (every
  testbench task is inlined at each call), and gcc needs over 15 minutes for
  it at ``-O2`` but 30 seconds at ``-O0``. ``dv/tb/cold_objs.mk`` compiles
  every generated file with a function over 50,000 lines, like the start-up
  code, without optimization.
* The evaluation code is compiled at ``-O1`` with
  ``--param=sccvn-max-alias-queries-per-access`` limited, because gcc's value
  numbering took half the compile time of the largest files. Compiling it at
  ``-O0`` would slow every test.
* ``gf_mul_flat`` in ``hf_corr_pkg`` carries a Verilator ``no_inline_task``
  pragma. Inlined, its thousands of calls gave every subchannel instance its
  own 18 MB of model code.

The eight host slices share one ``hf_host`` class, because
``dv/tb/hf_tb.vlt`` keeps Verilator from inlining ``hf_host``
(``no_inline``) and every slice takes its number as an input, so the
model holds the slice's code once. In the instrumented model each
evaluation function of ``hf_subch`` and ``hf_host`` is still written once per
instance, because each copy names its own instance in its assertion messages
and reads its parent's signals directly. Hierarchical verilation with
``hf_host`` as a ``hier_block`` stops with an internal error of Verilator
5.052 on the generated parameter file of its type parameters.

``.ci/run`` keeps the ccache objects of every C++ compile in
``/var/cache/hf-pmc/ccache``, outside the clone and the home folder, with a
limit of 20 GB, and prints the cache statistics at the end of the run. A CI
run of a tree that was run before on the same machine therefore compiles
warm. Only the object compiles are cached: every test, proof and mutant run
is carried out in full every time. About a fifth of the objects of a unit
testbench still miss in a fresh clone, because the units that compile the
fast and slow code at the same level share one cache key for their two
precompiled headers.

``dv/tb/run_tests.sh`` hands the test list to ``scripts/run_slot.py``, which
starts up to ``TOP_RUN_JOBS`` workers. Each worker takes a job slot and keeps
it, running one test after another, until the list is empty. The tests named
in ``TOP_FIRST`` (``dv/mk/top.mk``), the longest ones, start first so that
none of them runs alone at the end of the stage. Every test prints its wall
and processor time when it ends.

The mutant stage spends nearly all of its time compiling testbenches, so the
runner keeps each mutant's compile small (see Mutation testing, Running the
mutants). It rebuilds only the binaries whose sources include the mutated file,
compiles each mutant's model as one C++ file and reuses the Verilator runtime
objects, runs only the test and seed that the row names, and calls each
target with ``FAIL_FAST=1`` and ``make -S``. The unit testbenches that run
for only seconds are compiled without optimization. The proof of a row in
``dv/mutants/equivalent.tsv`` starts beside its test, runs its partitions
under the job server and is stopped if the test kills the mutant.

The test runner and the mutant runner each own the slot that their stage was
started in and take further slots from the job server. Both poll their own
slot and the job server together and read a token only without blocking. No
runner waits for a second slot while it holds one, and a mutant gives its
slot back before it waits for its proof, so two stages cannot hold the last
two slots and wait on each other.

CI time
~~~~~~~

``.ci/run`` of the present tree passed from a clean clone with an empty home
folder on eight cores in 2,637 s (44 minutes, 14,288 processor seconds) with
131 of its 833 compiles found in a new object cache, and with four layout
runs and another top-level build beside it, so ``mutants-ci`` waited for
memory. It then passed on two cores (``taskset -c`` with two processors, so
``nproc`` gives two job slots) in 4,794 s (80 minutes, 9,359 processor
seconds) with the cache warm from that run (820 of 828 compiles found),
against the limit of 100 minutes. Two unit syntheses and one layout run
held other cores and up to about 10 GB of the memory during its first 40
minutes. The eight-core figure misses the aim of about 30 minutes. Only
``README.md`` and documents changed after these runs.

The release tree passed on eight cores in 1,047 s (17 minutes, 7,745
processor seconds) with 477 of its 829 compiles found in the cache. Its
stage times are in the first column of the table below.

One CI run of an earlier state of this tree, with the same proofs and nearly
the same RTL, failed because the tracker proof did not end within its 900 s
limit, while the same proof takes 2 to 16 s in every other run. The cause was
not found. The proofs now run outside the make job server, start right after
the top-level builds, and the runner prints the processes still running when a
limit passes.

The table gives wall and processor seconds per stage of the release tree's
run, of the present tree's two-core run, and of two runs of an earlier tree, the first with the tag table in its own module,
before the timeout flag change of the host port and the input stages. That
tree passed on eight cores with the object cache empty (ccache had just been
installed) and no other heavy job on the machine, and on two cores
(``taskset -c`` with two processors, so ``nproc`` gives two job slots) with
the cache warm, against the limit of 100 minutes. The AES, XTS and key unit
stages did not exist then.

====================== =============== =============== =============== ===============
Stage                  Release tree,   Tag table tree, Tag table tree, Present tree,
                       8 cores         8 cores, cold   2 cores, warm   2 cores, warm
====================== =============== =============== =============== ===============
``mutants-ci``         764 / 3,429     831 / 5,450     1,969 / 2,815   2,387 / 4,547
``test-top-default``   740 / 1,590     589 / 1,424     735 / 1,058     1,400 / 1,670
``test-top-minimal``   634 / 818       469 / 708       306 / 304       819 / 818
``test-host``          242 / 238       378 / 431       275 / 272       287 / 285
``formal``             153 / 203       114 / 161       101 / 147       200 / 193
``test-sparing``       142 / 196       370 / 748       186 / 290       257 / 377
``elab-default``       134 / 148       139 / 159       150 / 149       188 / 206
``elab-minimal``       128 / 142       137 / 157       145 / 146       209 / 202
``lint-crypto``        117 / 104       not run         not run         145 / 144
``test-xts-wr``        89 / 89         not run         not run         116 / 117
``test-xts-dec``       86 / 87         not run         not run         102 / 103
``test-subch``         80 / 97         122 / 124       36 / 35         38 / 38
``test-regs``          77 / 75         125 / 118       93 / 93         76 / 76
``test-errmgr``        72 / 64         104 / 97        62 / 61         65 / 65
``test-aes``           63 / 54         not run         not run         50 / 51
``test-sched``         54 / 78         39 / 43         24 / 24         49 / 50
``test-corr``          53 / 103        85 / 137        68 / 96         102 / 106
``lint-default``       39 / 38         44 / 43         35 / 35         46 / 44
``lint-minimal``       37 / 37         42 / 43         35 / 35         45 / 45
``test-tracker``       29 / 29         52 / 51         34 / 33         42 / 42
``elab-crypto``        29 / 32         not run         not run         47 / 50
``coverage``           23 / 23         19 / 19         19 / 19         68 / 52
``test-retpath``       16 / 21         57 / 48         24 / 24         26 / 26
``test-keys``          14 / 9          not run         not run         9 / 8
``test-prim``          13 / 9          38 / 37         10 / 10         8 / 8
``test-ecc``           12 / 12         32 / 31         11 / 13         9 / 10
``test-scrub``         11 / 11         60 / 59         16 / 16         16 / 17
``test-rs``            9 / 9           9 / 9           10 / 10         9 / 9
All stages             1,047 / 7,745   1,410 / 10,097  3,406 / 5,685   4,794 / 9,359
====================== =============== =============== =============== ===============

The mutant stage no longer sets the length of the run by itself. Row M071
used to run for 26 minutes until the sparing testbench's job limit of 100,000
cycles. The testbench's progress watchdog (see Scrubber and sparing unit
tests) now stops that run 9,601 cycles after its pass hangs, at cycle 15,310
of seed 1. The whole row, nearly all of it the rebuild of the sparing
testbench, took 4 minutes 53 s in the cold run of the tag table tree and 76 s
in the warm run of the release tree.

Two other trees were timed on two cores. The tree before the watchdog and the
tag table module passed in 3,810 s (64 minutes, 7,297 processor seconds) with
the cache warm from an eight-core run. The tree with the timeout flag change,
before the input stages, passed from a clean clone on six cores in 1,303 s
(6,668 processor seconds), with 417 of its 707 compiles found in the cache,
and then on two cores in 3,903 s (65 minutes, 7,659 processor seconds) with
703 of 707 found. That two-core run had ``mutants-ci`` at 2,058 s and
``test-top-default`` at 897 s. A layout run held two other cores and up to
12.4 GB of the memory during the six-core run and the first 40 minutes of
the two-core run.

Layout build tests
------------------

``make test-top-pnr`` builds the top-level testbench with ``HF_TB_PNR``
defined, which instantiates ``hf_pmc_pnr_top`` (two hosts, two subchannels,
the layout build's smaller tracker and queues) in place of ``hf_pmc_top`` and
starts the reference model at that size. It runs the 53 tests of
``dv/gate/pnr_tests.txt``, and the file lists the tests left out with their
reasons, most of which drive hosts or subchannels that this build does not
have. The target is not part of CI, and its last recorded run was of the RTL
before the tag table moved into ``hf_host_tags``, so no run of the release
RTL is recorded. In that run ``throughput`` failed at 0.764 against 0.85,
because the tracker of this build holds 128 entries, 64 per host, and it is
listed in ``dv/gate/pnr_known_issues.txt``. The other 52 tests passed. Tests
that name hosts or subchannels 2 to 7 in part (``dev_fault``,
``ptl_poisoned``, ``ext_share``, ``ext_random``) check less here than in the
shipped build.

``make gate-test`` runs every test marked ``gate`` (or the one that
``GATE_TEST`` and ``GATE_SEED`` name) on the netlist that
``make synth`` writes, through ``dv/gate/hf_gate_pmc_pnr_top.sv``, which packs
the port structs to the netlist's flat ports and stops elaboration if a port
width differs from the RTL. The tests marked ``gate`` read no signal inside
the design. ``doc/synthesis.rst`` (Gate-level checks) gives the results.

Known failures
--------------

The top-level tests that fail on the present design are listed with their
reasons in ``dv/tests/known_issues.txt``, and ``make test-top`` reports them
as ``KNOWN``. A line that names a seed after the test covers that seed alone.
The list is empty on this release.

Limits
------

The error manager tests turn sparing off. The model cannot tell a dropped
demand record from a merged one, so ``SCRUB_DROP`` is only bounded by the
records that no scrub took. A demand record that no scrub took stays due, so a
later patrol read of its line is reported as a demand scrub and its record is
not counted. A demand scrub of a line that sparing may still re-encode is
reported as a sparing read and is counted. A host read removed by a port reset
leaves its expected AR behind for good, so a later unexpected host read of
that line goes unnoticed, and so does one on a line that a read moved by a map
commit could have used. While the marking of a rank is open, a demand record
that only the normal layout gives is counted as possible, so a scrub of such a
line is accepted whether or not the design made the record. A run that spares
a whole rank is not walked at its end, because the model checks the lines of a
sparing range only up to 2^20, and a test that ends with such a run going
(``random``, ``throughput_dead``, ``prst_rmw_*``, ``prst_corrector``) leaves
its background reads open. A sparing or scrub write-back answered with an
error is taken to leave the line as stored before.

Some outcomes of the interface specification are checked only in part. A
read of a host that follows a write of the same host to the same line is
predicted when it is sent, with the write stored. If the write then times out,
it may never be stored, so the read is checked for its status only, unless a
full write of the host that is still outstanding lies between the two. Such
writes time out before they reach the firewall mostly at a closed host, whose
requests wait in its ingress queue (``timeout_race``). A
violation that times out after its request credit came back may or may not
have been checked by the firewall before the timeout, and the model cannot
tell, so its event is optional. Only in ``fw_timeout_late`` is one such
violation known to have been checked, and its event is required. The host link takes a
request whose credit has not come back as still in the ingress queue, so a
port that returned the credit of a request only after the firewall had
checked it would fail ``fw_timeout_early`` even if it logged correctly. A write
that times out leaves its line unknown unless a later full write of the same
host to the line was sent before the timeout response, so a timed-out write
followed only by partial writes is checked for its order by no read. A host
read that reaches the port after a scrub read which writes nothing back is
accepted, so the order of a host read against such a scrub is checked by the
data only.
