Interface specification
=======================

Hoarfrost-PMC connects eight host ports to eight AXI4 subchannel ports. You
see it through four kinds of port: the host ports, on which requests arrive
and responses leave, the subchannel ports, which carry lines and their check
bytes to the DRAM controllers, the APB register port and the MSI port. This
page gives what you need to drive and check the block at those ports.

Clock and reset
---------------

The block has one clock, ``clk_i``, planned at 425 MHz, and one active-low
asynchronous reset, ``rst_ni``. Every port samples on the rising edge of
``clk_i``. APB runs on the same clock.

While ``rst_ni`` is low, every output valid is low, no host credit is
granted and every ready is low except ``axi_b_ready_o`` and
``axi_r_ready_o``, which are don't-care. After ``rst_ni`` rises, the pool
map loads the static partition into the permission copies, which takes 512
cycles. Only then do the host ports begin to grant request credits, so no
port accepts a transfer while the logic behind it is in reset or still
loading.

A block reset ends every transaction. Requests outstanding when ``rst_ni``
falls are never answered, and AXI commands still outstanding are forgotten,
so you must also reset the memory side or let it finish before ``rst_ni``
rises. Every host must drop its credits, treat all its tags as free and give
fresh response credits after the reset. The fatal state, port resets in
progress and ``host_port_rst_done_o`` are cleared. A host port reset is not
a reset of flops and is described with the host port.

Configuration
-------------

Sizes are set at build time by ``hf_pkg::hf_cfg_t``. Two builds ship: the
default build (``HF_CFG_DEFAULT``) and the minimal build
(``HF_CFG_MINIMAL``), which leaves out the scrubber, the sparing engine and
the dynamic extent manager. Both builds have the same ports.

============== ======= ==========================================
Field          Default Meaning
============== ======= ==========================================
NumHosts       8       Host ports
NumSubch       8       Subchannel ports
IngressDepth   16      Request credits per host port
RspCreditMax   32      Response credits a host may hold
TrkEntries     1024    Tracker entries shared by all hosts
TrkReserved    32      Entries every host can always obtain
TrkHostMax     256     Entries one host can hold at most
HostQDepth     8       Descriptors per host queue per subchannel
RdCtx          128     Read contexts (return slots) per subchannel
WrCtx          64      Write contexts per subchannel
RdCtxHostCap   32      Read contexts one host may hold per subchannel
WrCtxHostCap   16      Write contexts one host may hold per subchannel
TimeoutTicks   255     Default request timeout in ticks
TimeoutPrescale 256    Default cycles per timeout tick
============== ======= ==========================================

Host port
---------

Each host port is a credit-based transaction interface with one-beat
requests and one-beat responses. The request and response types are the
type parameters ``req_t`` and ``rsp_t`` of ``hf_pmc_top``, by default
``hf_pkg::hf_host_req_t`` and ``hf_pkg::hf_host_rsp_t``.

Signals
~~~~~~~

========================= ====== ==================================================
Signal                    Dir    Meaning
========================= ====== ==================================================
``host_req_valid_i[h]``   in     Request beat valid
``host_req_i[h]``         in     Request (``req_t``)
``host_req_credit_o[h]``  out    One request credit returned to the host per pulse
``host_rsp_valid_o[h]``   out    Response beat valid
``host_rsp_o[h]``         out    Response (``rsp_t``)
``host_rsp_credit_i[h]``  in     One response credit given to the block per pulse
``host_fatal_o[h]``       out    The port is in the fatal state
``host_port_rst_i[h]``    in     Port reset request
``host_port_rst_done_o[h]`` out  Port reset has retired every old transaction
========================= ====== ==================================================

Request fields
~~~~~~~~~~~~~~

========== ===== =============================================================
Field      Bits  Meaning
========== ===== =============================================================
``opcode`` 3     ``HF_OP_RD`` (0), ``HF_OP_WR`` (1) or ``HF_OP_WR_PTL`` (2)
``tag``    8     Host-chosen tag, unique among the host's outstanding requests
``addr``   40    Host line address (64 B lines, byte address bits 45 to 6)
``mask``   64    Byte enables of a write, bit ``i`` for data byte ``i``
``poison`` 1     Write data is poisoned
``data``   512   Write data, byte ``i`` in bits ``8i+7`` to ``8i``
========== ===== =============================================================

A read ignores ``mask``, ``poison`` and ``data``. ``HF_OP_WR`` writes the
whole line and must carry a mask of all ones. ``HF_OP_WR_PTL`` writes the
bytes whose mask bit is set and must carry a nonzero mask. The block turns a
partial write into a read-modify-write of the stored line.

Response fields
~~~~~~~~~~~~~~~

========== ===== =============================================================
Field      Bits  Meaning
========== ===== =============================================================
``kind``   1     ``HF_RSP_DATA`` (0) for a read, ``HF_RSP_CPL`` (1) for a write
``tag``    8     Tag of the request
``status`` 3     See the status table
``poison`` 1     The read data is poisoned and must not be consumed
``data``   512   Read data, valid only for ``HF_RSP_DATA`` with ``HF_ST_OK``
========== ===== =============================================================

================== ==== =====================================================
Status             Code Meaning
================== ==== =====================================================
``HF_ST_OK``       0    Done. A read may still carry ``poison``.
``HF_ST_DECODE_ERR`` 1  No decoder window holds the address
``HF_ST_PERM_ERR`` 2    The host has no permission for this access
``HF_ST_TIMEOUT``  3    The request was not answered within its timeout
``HF_ST_MEM_ERR``  4    The memory answered a write with an error response
================== ==== =====================================================

An error response has the kind of its request, no data (zero) and
``poison`` low. A request that gets ``HF_ST_DECODE_ERR`` or
``HF_ST_PERM_ERR`` never reaches memory, and no data from a foreign extent
is ever returned.

Credits
~~~~~~~

The block grants request credits with ``host_req_credit_o``, one per pulse.
After reset and the partition load it grants ``IngressDepth`` credits, at
most one per cycle, and afterwards returns one for each request that leaves
its ingress queue. The host spends one credit for each request beat.

The host grants response credits with ``host_rsp_credit_i``, one per pulse,
and may hold back as many as it likes. The block holds at most
``RspCreditMax`` of them and spends one for each response beat. A host that
grants no response credits receives no responses, and its requests time out
in turn, but it slows no other host.

Protocol errors and the fatal state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following are host protocol errors:

* a request beat without a credit,
* an opcode other than the three above,
* ``HF_OP_WR`` with a mask that is not all ones, or ``HF_OP_WR_PTL`` with a
  zero mask,
* a tag that is still outstanding,
* a response credit that would raise the block's count above
  ``RspCreditMax``.

A protocol error puts the port into the fatal state. From the next cycle the
port raises ``host_fatal_o``, grants no credits, discards request beats and
response credits without further checks and sends no responses. A response
chosen in the cycle of the error can still leave in the first cycle of
``host_fatal_o``. The port retires its outstanding work as an abort-mode port
reset does (see below), but keeps every tag busy and answers none of them.
Only a port reset leaves the fatal state. ``host_fatal_o`` falls in the
cycle after the reset is requested, and the reset then runs as described
below. The other ports keep running.

Timeouts
~~~~~~~~

Every accepted request ages on a tick of ``timeout_prescale`` cycles. A
request that has not been answered after ``timeout_ticks`` ticks gets a
response with ``HF_ST_TIMEOUT``, and its tag becomes free. A late response
to the old request is never delivered. A timed-out write may or may not have
reached memory, and you must not rely on either. A timed-out read has no
effect.

Port reset
~~~~~~~~~~

A port reset retires everything the port has accepted and brings the port
back with free tags and fresh credits, while the other ports keep running.
You request it with ``host_port_rst_i`` or with the port reset bit of the
port's ``HOST_CTRL`` register. Either request is latched, so a request of one
cycle runs the whole reset. Let ``t`` be the first cycle in which either
request is high. Every request accepted before ``t`` is an old request.

============================= ==============================================
Cycle                         Port
============================= ==============================================
``t``                         Outputs are still those decided before ``t``.
                              A request beat or response credit given in
                              ``t`` is discarded.
``t + 1`` until the port      No request credit and no response. Request
leaves                        beats are discarded without protocol checks,
                              response credits are ignored and
                              ``host_port_rst_done_o`` is low.
After the last old            ``host_port_rst_done_o`` rises and stays high
transaction is retired        until the next port reset is requested.
First cycle with both         The port leaves reset at the end of this cycle
requests low and done         if done has risen, else at the end of the cycle
                              in which it rises.
After leaving                 The first fresh request credit is granted in
                              the first cycle out of reset, then one per
                              cycle up to ``IngressDepth``.
============================= ==============================================

Old requests are never answered, neither during the reset nor after it. The
port steps the generation of every tag at ``t + 1``, so an old response can
never match a new request that reuses the tag. When the port has left, you
may reuse every tag at once. You must drop the request credits you held at
``t``, including a credit pulse in ``t``. The block holds no response credit
after ``t``, so you give fresh response credits from the cycle in which the
first fresh request credit arrives. ``host_port_rst_done_o`` and the
``HOST_STATUS`` bits (fatal, port reset active, port reset done) follow the
same timing.

The mode is the drain bit of ``HOST_CTRL``, sampled in cycle ``t``. In abort
mode the port's descriptors queued at the subchannel schedulers are removed
without being issued. In drain mode its queued writes, partial writes
included, are still issued and only its queued reads are removed. In both
modes requests that have not yet been queued are dropped, and commands
already issued to AXI complete with their data and completions discarded.
A partial write whose read has been issued always completes its merge and
write-back. The effect of old requests on memory is therefore:

============================================ ========== ==========
Old request                                  Abort      Drain
============================================ ========== ==========
Read                                         no effect  no effect
Write not yet queued at its scheduler        not stored not stored
Write queued, not yet issued                 not stored stored
Write or partial write already issued        stored     stored
============================================ ========== ==========

You cannot see which old writes were queued or issued, so treat each old
write as stored or not. Each one is stored whole or not at all, and if an old
write to a line is stored, every older write of the port to that line is
stored too. Every old write that is stored has landed by the time
``host_port_rst_done_o`` rises, so a read after the reset returns the final
contents. The targets under full traffic are that a port reset retires all
old transactions within 2,048 cycles of ``t``, and that the other ports lose
at most 10% of their throughput over that time. Both are measured by
``make test-top``.

Address map and extents
-----------------------

A host addresses 64 B lines with a 40-bit line address. Device memory is
8,192 extents of 256 MB (2\ :sup:`22` lines), 1,024 on each subchannel. The
extent of a subchannel line address ``line`` on subchannel ``s`` is ``{s,
line[31:22]}``.

Each host has eight decoder windows. A window holds a base and a size in
256 MB units of the host address, a way count of 1, 2, 4 or 8, a
granularity of 256 B or 4 KB, a first subchannel that is a multiple of the
way count and a local extent base. For host line address ``A`` the window
hits when ``base <= A[39:22] < base + size``, and the lowest-numbered hit
wins. With ``O = A - base * 2^22``, ``g`` equal to 2 for 256 B or 6 for 4 KB
and ``w`` equal to log2 of the way count:

* the subchannel is ``first_subch + O[g+w-1:g]``,
* the subchannel line address is ``((O >> (g + w)) << g) + O[g-1:0] +
  local_base * 2^22``.

A miss returns ``HF_ST_DECODE_ERR``.

The default map gives host ``h`` one window: base 0, 256 GB, 8 ways at
4 KB from subchannel 0, local extent base ``h * 128``. Its static partition
gives host ``h`` the extent slots ``h * 128`` to ``h * 128 + 127`` on every
subchannel with read and write permission, and no other host any permission
on them. The block runs in this map without any register write.

An extent is free, owned by one host with read and write permission, shared
read-only by a set of hosts, or releasing. A read needs read permission and a
write needs write permission. Adding and releasing extents at run time is
done by the extent manager, which is not yet built.

Ordering and outcomes
---------------------

Requests of one host to one line take effect in the order the host port
accepted them. A read returns the data of the host's last earlier write to
that line, merged with any earlier partial writes. Requests of one host to
different lines, and requests of different hosts, have no order, and
responses return in any order. Match responses to requests by tag.

========================================= ===================================
Case                                      Outcome
========================================= ===================================
Two hosts read a shared read-only line    Both get the stored data
A host writes a shared read-only line     ``HF_ST_PERM_ERR``, no effect
A host touches an extent it does not own  ``HF_ST_PERM_ERR``, no effect
Write with ``poison`` set                 Later reads return ``poison``
Partial write to a poisoned or            The line stays poisoned
uncorrectable line
Full write to a poisoned line             Later reads return the new data
Read of a line with a correctable error   ``HF_ST_OK`` with the corrected
                                          data, ``poison`` low
Read of an uncorrectable line             ``HF_ST_OK`` with ``poison``
AXI read error response                   ``HF_ST_OK`` with ``poison``
AXI write error response                  ``HF_ST_MEM_ERR``, line contents
                                          unspecified
========================================= ===================================

A line is correctable when the decoder of :doc:`ecc` decodes it: up to 8
wrong symbols anywhere in a rank without a failed device, which covers every
pattern on one x4 device, and with a failed device up to 4 wrong symbols
besides that device. Any other line is returned with ``poison``, never with a
partial correction. A corrected read returns at most 48 cycles later than a
clean one, and responses to one host from one subchannel keep their R
arrival order.

Subchannel ports
----------------

Each subchannel port is an AXI4 manager with 512-bit data and a 128-bit
WUSER and RUSER field. The structs are ``hf_axi_ax_t`` (AW and AR),
``hf_axi_w_t``, ``hf_axi_b_t`` and ``hf_axi_r_t`` in ``hf_pkg``.

=============== ===========================================================
Field           Use
=============== ===========================================================
AWID, ARID      8 bits. ARID is a read context (0 to 127), AWID a write
                context (0 to 63). IDs are reused only after their response.
AWADDR, ARADDR  38 bits, the subchannel line address times 64
AxLEN           0 (one beat)
AxSIZE          6 (64 B)
AxBURST         INCR
WSTRB           All ones
WLAST           1
WUSER, RUSER    The 16 check bytes, check byte ``j`` in bits ``8j+7`` to ``8j``
BRESP, RRESP    OKAY, or an error as described above
=============== ===========================================================

The block keeps ``axi_b_ready_o`` high. ``axi_r_ready_o`` can drop for a
few cycles while lines that need correction are returned, and for longer
when they arrive faster than one every 4 cycles. The memory must then hold R
as AXI requires. It may have up
to 128 reads and 64 writes outstanding on one port, and the memory may
answer them in any order. Requests with different IDs have no order; the
block never has two commands outstanding on one line when one of them is a
write.

Every line is stored as an RS(80,64) codeword with data byte ``i`` in WDATA
byte ``i`` and check byte ``j`` in WUSER byte ``j``. Device ``d`` of the
addressed rank holds codeword bytes ``8d`` to ``8d+7``: devices 0 to 7 the
data bytes and devices 8 and 9 the check bytes. The rank is
``line[31:30]``. A poisoned line is written with its check bytes XORed with
the poison marking, 16 bytes of ``0x5a``. The code, the remainder and the
layouts of a failed or spared device are defined in :doc:`ecc`.

Error reporting
---------------

The error manager counts errors per DRAM device, marks a failing device, keeps
a list of poisoned lines and reports events through a queue and the MSI port.
You read its state through the register block (``DEV_CORR``, ``DEV_UNCORR``,
``RANK_STATE``, ``POISON_*`` and ``EVQ_*``). The error manager is built and
unit-tested but not yet connected to the top level.

Devices and counts
~~~~~~~~~~~~~~~~~~

Device ``d`` of rank ``r`` on subchannel ``s`` has the index ``40 s + 10 r +
d``, 320 devices in the default build. Each device has three 16-bit counts
that saturate at 65,535 and are cleared only by ``rst_ni``.

============================= ===================================================
Line reported                 Effect on the counts
============================= ===================================================
Corrected                     Each device with corrected symbols adds them to
                              its corrected count and to its bucket.
Corrected, failed group only  The corrected counts grow as above, and no bucket
                              grows. This is a line whose corrections all lie
                              on the failed device's group.
Uncorrectable                 Every device of the rank adds one to its
                              uncorrectable count, because a failed decode
                              cannot say which devices hold the errors. No
                              bucket grows.
AXI read error                No count changes.
============================= ===================================================

Every ``leak_period`` cycles each nonzero bucket is lowered by one. A
``leak_period`` of zero turns the leak off. The timer restarts from zero when
``leak_period`` changes from zero. The buckets are lowered by a sweep that
completes within 640 cycles plus two cycles for each indirect read of the
counts during the sweep, so you see a leak in full only after that time. A
tick that arrives while a sweep runs starts another sweep at its end, and
further ticks in that time are lost.

Failed devices
~~~~~~~~~~~~~~

After any update that raises a bucket, the error manager compares the bucket
with ``bucket_threshold``.

* If the bucket is above the threshold and the rank has no failed device,
  the device is marked failed, ``HF_EV_DEV_FAILED`` is raised and, if
  ``spare_en`` is set at that moment, sparing of the rank is requested.
* If the rank already has a different failed device and this update takes
  the bucket from at or below the threshold to above it, the device is not
  marked and ``HF_EV_DEV_REFUSED`` is raised. A bucket that stays above the
  threshold raises no further refusal until it has leaked back to the
  threshold.
* A raise of the failed device's own bucket has no effect on the marking.

A lowered threshold therefore takes effect at the next correction of a
device. A threshold of 65,535 turns marking off. A marking is cleared only by
``rst_ni``. From the cycle after the marking the failed-device table shows the
device (``RANK_STATE``), and new reads of the rank use the degraded layout.

Poison list
~~~~~~~~~~~

Each uncorrectable line and each line read with an AXI error is entered in the
poison list with its subchannel, in the order the error manager takes the
records. A line equal (subchannel and line address) to the most recently
entered one is not entered again. An older entry for the same line is not
searched for, so the list can hold duplicates.

The list holds 256 entries and is cleared only by ``rst_ni``. The entry that
fills it raises ``HF_EV_POISON_FULL`` once (``info`` is 256). From then on
``poison_full_o`` (``POISON_STATUS`` bit 16) stays set and new lines are not
entered, while their events are still raised.

Events
~~~~~~

An event record is an ``hf_pkg::hf_event_t``. Fields that a kind does not use
are zero, and ``dev`` is 15 where no device applies.

===================== ======= ======= =============== ============ =============
Kind                  subch   rank    dev             hosts        info
===================== ======= ======= =============== ============ =============
``HF_EV_CORRECTED``   s       line    most corrected  requester    line address
                              31:30   symbols [#]_    [#]_
``HF_EV_UNCORR``      s       line    15              requester    line address
                              31:30
``HF_EV_RD_ERR``      s       line    15              requester    line address
                              31:30
``HF_EV_WR_ERR``      s       0       0               requester    0
``HF_EV_FIREWALL``    target  line    1 for a write,  violating    line address
                              31:30   0 for a read    host
``HF_EV_DEV_FAILED``  s       r       marked device   0            bucket
``HF_EV_DEV_REFUSED`` s       r       refused device  0            bucket
``HF_EV_POISON_FULL`` 0       0       15              0            256
``HF_EV_OVERFLOW``    0       0       0               lost events  group counts
===================== ======= ======= =============== ============ =============

Events of other units keep the fields that the reporting unit gives them.

.. [#] The lowest device on a tie, 15 when no device has a count (for example
   a corrected line of a spared rank whose corrections lie on the dropped
   group).
.. [#] One bit per host, the host of the request for host reads and
   read-modify-writes, zero for scrub and sparing reads.

Every correction record, write error, violation and unit event gives one
event. A record's own event is queued before any marking event it causes, and
``HF_EV_POISON_FULL`` follows the event of the line that filled the list.
Events from different sources have no order.

Event queue and overflow
~~~~~~~~~~~~~~~~~~~~~~~~

The queue holds 64 records: up to 63 stored events and, behind them, an
overflow record. ``evq_count_o`` (``EVQ_STATUS``) counts both, and
``evq_overflow_o`` is set while the overflow record is at the head. A pop of
an empty queue is ignored.

An event is lost when it finds 63 stored events, or when its source's input
queue is full. The error manager takes one item a cycle and one cycle per
device update, and each subchannel has room for four waiting records and
every other source for two. Counts of a record lost at the input are lost as
well. Lost events are counted as follows:

* An event that finds 63 stored events opens the overflow record and is
  counted in it.
* Events lost at the input are counted at once. They open the overflow record
  at the next event that finds the queue full, or when the error manager has
  nothing left to process, whichever comes first. Stored events keep arriving
  until then.
* While the overflow record is open, every new event is counted in it and
  none is stored, so the stored records and the overflow record stay in the
  order of the losses.
* When you pop the overflow record, which is always last, the counts restart
  from zero and new events are stored again. An event in the same cycle as
  that pop is stored. Otherwise a pop does not make room for an event of the
  same cycle.

The overflow record has kind ``HF_EV_OVERFLOW``, ``hosts`` holds the number of
lost events (saturating at 255) and ``info[4g+3:4g]`` the number lost in group
``g`` (saturating at 15).

===== ==============================================================
Group Kinds
===== ==============================================================
0     ``HF_EV_CORRECTED``
1     ``HF_EV_UNCORR``
2     ``HF_EV_RD_ERR``
3     ``HF_EV_WR_ERR``
4     ``HF_EV_FIREWALL``
5     ``HF_EV_DEV_FAILED``, ``HF_EV_DEV_REFUSED``, ``HF_EV_POISON_FULL``
6     ``HF_EV_SPARE_DONE``, ``HF_EV_SPARE_ERR``
7     ``HF_EV_EXT_DONE``, ``HF_EV_EXT_ERR``, ``HF_EV_EXT_TIMEOUT`` and
      every other kind
===== ==============================================================

Indirect reads
~~~~~~~~~~~~~~

The register block reads counts and poison entries with ``stat_rd_i``,
``stat_sel_i`` and ``stat_idx_i`` in the APB setup phase, and
``stat_data_o`` holds the word in the next cycle.

========== ===================== ==============================================
stat_sel_i Register              Word
========== ===================== ==============================================
0          ``DEV_CORR[i]``       ``[15:0]`` corrected symbols
1          ``DEV_UNCORR[i]``     ``[15:0]`` uncorrectable lines, ``[31:16]``
                                 bucket
2          ``POISON_LINE[i]``    line address of entry ``i``
3          ``POISON_INFO[i]``    ``[2:0]`` subchannel, ``[31]`` valid
========== ===================== ==============================================

An index past the last device or at or above the poison entry count reads
zero. A count read returns every update written before the setup cycle. During
the 320 cycles after ``rst_ni`` in which the counts are cleared, count reads
return zero, and records wait in the input queues.

Register port
-------------

The APB port (``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``,
``apb_paddr_i``, ``apb_pwdata_i``, ``apb_prdata_o``, ``apb_pready_o``,
``apb_pslverr_o``) follows APB3 with a 16-bit byte address and 32-bit data.
The register block is not built yet: every access completes in its access
phase with ``apb_pslverr_o`` high and ``apb_prdata_o`` zero.

Interrupt port
--------------

The MSI port (``msi_valid_o``, ``msi_data_o``, ``msi_ready_i``) carries one
message per valid and ready handshake. ``msi_data_o`` is ``msi_data`` as it
was in the cycle the message was raised, and ``msi_valid_o`` and
``msi_data_o`` hold until ``msi_ready_i``, whatever happens to ``msi_en`` in
the meantime.

A message is requested in every cycle in which the event queue is not empty
and either was empty in the previous cycle or had a record popped in the
previous cycle. So you get one message when the queue turns non-empty and
another after each pop that leaves records behind.

* A request while a message waits for ``msi_ready_i``, or in the cycle of its
  handshake, is covered by that message and sends no other.
* A request while ``msi_en`` is low is kept as long as the queue is not
  empty, and its message is raised once ``msi_en`` is set. A queue that you
  drain in the meantime cancels it.
* A message is raised only while the queue is not empty, in the cycle after
  the request at the earliest.
