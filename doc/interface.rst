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

============ === ===== =========================================
Signal       Dir Width Meaning
============ === ===== =========================================
``clk_i``    in  1     Clock of every port and of the APB port
``rst_ni``   in  1     Block reset, asynchronous and active low
============ === ===== =========================================

``rst_ni`` may fall at any time and must rise synchronously with ``clk_i``.
While ``rst_ni`` is low, every output valid is low, no host credit is
granted and every ready is low except ``apb_pready_o``, which stays high so
that an access phase in reset completes with PSLVERR, and ``axi_b_ready_o``
and ``axi_r_ready_o``, which are don't-care. After ``rst_ni`` rises, the pool
map loads the static partition into the permission copies, which takes 512
cycles. Only then do the host ports begin to grant request credits, so no
port accepts a transfer while the logic behind it is in reset or still
loading.

A block reset ends every transaction. Requests outstanding when ``rst_ni``
falls are never answered, and AXI commands still outstanding are forgotten,
so the memory side of every subchannel port must be in reset whenever
``rst_ni`` is low, as AXI's single ARESETn requires. Every host must drop its
credits, treat all its tags as free and give fresh response credits after
the reset. The fatal state, port resets in
progress and ``host_port_rst_done_o`` are cleared. A host port reset is not
a reset of flops and is described with the host port.

Configuration
-------------

Sizes are set at build time by ``hf_pkg::hf_cfg_t``, the parameter ``Cfg``
of ``hf_pmc_top``. Its default, ``HF_CFG_BUILD``, is the minimal build when
the macro ``HF_BUILD_MINIMAL`` is defined and the default build otherwise.
Two builds ship: the default build (``HF_CFG_DEFAULT``) and the minimal build
(``HF_CFG_MINIMAL``), which leaves out the scrubber, the sparing engine and
the dynamic extent manager. Both builds have the same ports, and the minimal
build leaves out the registers of the three units (see Register port).

=============== ======= ===============================================
Field           Default Meaning
=============== ======= ===============================================
NumHosts        8       Host ports
NumSubch        8       Subchannel ports
IngressDepth    16      Request credits per host port
RspCreditMax    32      Response credits a host may hold
ErrRspDepth     4       Error responses a host port queues for a
                        response credit, besides the one it stages
TrkEntries      1024    Tracker entries shared by all hosts
TrkBanks        8       Tracker and write buffer banks
TrkReserved     32      Entries every host can always obtain
TrkHostMax      256     Entries one host can hold at most
HostQDepth      8       Descriptors per host queue per subchannel
RdCtx           128     Read contexts (return slots) per subchannel
WrCtx           64      Write contexts per subchannel
RdCtxHostCap    32      Read contexts one host may hold per subchannel
WrCtxHostCap    16      Write contexts one host may hold per subchannel
RdCtxRsv        8       Read contexts per subchannel kept for the
                        scrubber and the sparing engine
WrCtxRsv        8       Write contexts per subchannel kept for the
                        scrubber and the sparing engine
PendingDepth    4       Pending-list places per subchannel scheduler
CplDepth        16      Not used by this release
TimeoutTicks    255     Default request timeout in ticks
TimeoutPrescale 256     Default cycles per timeout tick
EventDepth      64      Records of the event queue
PoisonDepth     256     Entries of the poison list
SpareInFlight   8       Lines the sparing engine re-encodes at a time, at
                        most ``WrCtxRsv``
ScrubEn         1       Build the scrubber
SparingEn       1       Build the sparing engine
ExtentMgrEn     1       Build the extent manager
KeyIds          64      Key IDs of inline encryption, key ID 0 included
EncryptEn       0       Build inline encryption, which needs the extent
                        manager (not yet connected, see Inline encryption)
=============== ======= ===============================================

In the minimal build ``ScrubEn``, ``SparingEn``, ``ExtentMgrEn`` and
``EncryptEn`` are 0, and every other field is as in the default build.

Host port
---------

Each host port is a credit-based transaction interface with one-beat
requests and one-beat responses. The request and response types are the
type parameters ``req_t`` and ``rsp_t`` of ``hf_pmc_top``, by default
``hf_pkg::hf_host_req_t`` and ``hf_pkg::hf_host_rsp_t``.

Signals
~~~~~~~

Every host signal is a vector with one element per port, and ``[h]`` names
the element of host ``h``. The structs are packed, so ``host_req_i`` and
``host_rsp_o`` are packed arrays of ``NumHosts`` structs.

=========================== === ===== =============================================
Signal                      Dir Width Meaning
=========================== === ===== =============================================
``host_req_valid_i[h]``     in  1     Request beat valid
``host_req_i[h]``           in  628   Request (``req_t``)
``host_req_credit_o[h]``    out 1     One request credit returned to the host per
                                      pulse
``host_rsp_valid_o[h]``     out 1     Response beat valid
``host_rsp_o[h]``           out 525   Response (``rsp_t``)
``host_rsp_credit_i[h]``    in  1     One response credit given to the block per
                                      pulse
``host_fatal_o[h]``         out 1     The port is in the fatal state
``host_port_rst_i[h]``      in  1     Port reset request
``host_port_rst_done_o[h]`` out 1     Port reset has retired every old transaction
=========================== === ===== =============================================

Both directions are pushed without a ready. The block never refuses a request
beat that carries a credit and passes the checks below, and the host must take
every response beat in the cycle it is valid. The widths are those of the
default structs.

Request fields
~~~~~~~~~~~~~~

The fields of this table and the next are listed from the most significant
end of the packed struct.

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

==================== ==== ==================================================
Status               Code Meaning
==================== ==== ==================================================
``HF_ST_OK``         0    Done. A read may still carry ``poison``.
``HF_ST_DECODE_ERR`` 1    No decoder window holds the address
``HF_ST_PERM_ERR``   2    The host has no permission for this access
``HF_ST_TIMEOUT``    3    The request was not answered within its timeout
``HF_ST_MEM_ERR``    4    The memory answered a write with an error response
==================== ==== ==================================================

An error response has the kind of its request, no data (zero) and
``poison`` low. A write completion also carries zero data, and the data of a
read returned with ``poison`` is unspecified. A request that gets
``HF_ST_DECODE_ERR`` or ``HF_ST_PERM_ERR`` never reaches memory, and no data
from a foreign extent is ever returned.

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
in turn, but it slows no other host by more than 10% in responses per cycle.

The block keeps work that waits for a host's response credits from holding
what the other hosts need. A request frees its tracker entry when its memory
access is complete (its read data has arrived, or the B of its write or of its
partial write's write-back), and a write frees its write context at that B.
A finished write then waits for a credit in its host's own completion queue of
the subchannel, which holds ``hf_wr_ctx_host_max`` completions (28 in the
shipped builds). A host has at most that many writes of one subchannel issued
and not yet answered, so a host whose completions wait stops issuing writes
there without holding a write context. A finished read waits in its read
context, which holds its data.

A host is *open* while the block holds a response credit of it that no
response has been chosen to spend yet and no error or timeout response of the
host waits for a credit, and also while its port retires (see Port reset).
Otherwise it is *closed*. A closed host takes a tracker entry only while fewer
than ``TrkReserved`` of its requests that took one still have a response to
come back to its port, and on each subchannel no read or write
context beyond the ones every host can always take (see Register port,
``CTX_CAP``). Its further requests wait in its ingress queue and its
subchannel queues, so its request credits come back only as they move on.
The flag of cycle ``c`` governs the tracker in cycle ``c + 1`` and the
schedulers in cycle ``c + 2``, and a credit given in cycle ``c`` to a closed
host with no error or timeout response waiting opens it from cycle ``c + 1``.
A host that gives credits as fast as it takes responses stays open, so the
rule holds back only a host whose responses wait.

The reads that a host has in flight when it closes keep their read contexts
until it takes their responses or its port is reset. The present design
therefore misses the 10% figure when hosts that hold many read contexts of a
subchannel stop giving credits together (README, Known issues).

Both counts take effect one cycle late:

* A request credit pulsed in cycle ``c`` can be spent by a request beat from
  cycle ``c + 1``. A beat in cycle ``c`` that needs it is a protocol error.
* A response credit given in cycle ``c`` can pay for a response that appears
  at the port from cycle ``c + 2``.
* The block stops counting a response credit in the cycle its response
  appears, so you may give a credit in that same cycle without exceeding
  ``RspCreditMax``.
* A tag is free from the cycle in which its response appears, and a request
  beat in that cycle may reuse it. A beat that names the tag in an earlier
  cycle is a protocol error.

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

A protocol error puts the port into the fatal state. The port checks each
request beat in the cycle after it arrives, so a beat with an error in cycle
``c`` raises ``host_fatal_o`` from cycle ``c + 2``. A response credit
overflow in cycle ``c`` raises it from ``c + 1``. From that cycle the port
grants no credits, discards request beats and response credits without
further checks and sends no responses. Request beats and response credits
given in the cycle before ``host_fatal_o`` rises are discarded as well, and a
response chosen in that cycle can still leave in the first cycle of
``host_fatal_o``. The port retires its outstanding work as an abort-mode port
reset does (see below), but keeps every tag busy and answers none of them.
Only a port reset leaves the fatal state. ``host_fatal_o`` falls in cycle
``t + 1`` of that reset, and the reset then runs as described below. This
holds also when ``host_fatal_o`` rises in ``t`` itself (a beat with an error
in ``t - 2`` or a response credit overflow in ``t - 1``), so it is then high
for the one cycle ``t``. The
other ports keep running. The fatal state raises no event, and software sees
it in ``HOST_STATUS`` bit 0.

Timeouts
~~~~~~~~

Every accepted request ages on a tick of ``timeout_prescale`` cycles. A
request that has not been answered after ``timeout_ticks`` ticks gets a
response with ``HF_ST_TIMEOUT``, and its tag becomes free. A late response
to the old request is never delivered, so every accepted request gets
exactly one response, either its own or ``HF_ST_TIMEOUT``, unless a port
reset or the fatal state retires it. When the memory answers close to the
deadline, which of the two you get depends on cycles that are not visible at
the ports, and you must accept either. A timed-out write may or may not have
reached memory, and you must not rely on either. It is stored whole or not at
all, and if it is stored it keeps its place among the host's requests to that
line, so it never overwrites a later write of the host. A timed-out read has
no effect.

A request without permission is logged as a firewall violation when the
firewall checks it. If it times out before it reaches the firewall, it gets
``HF_ST_TIMEOUT`` and no violation is logged. If it times out after the check,
the violation stands and the host still sees ``HF_ST_TIMEOUT``.

The port counts ticks with one free-running prescaler and stamps each request
with the tick count of the cycle in which its beat arrives, one cycle before
it is accepted. A port checks one tag per cycle, so every tag is checked once
in 256 cycles. A request is therefore timed out no earlier than
(``timeout_ticks`` - 1) x ``timeout_prescale`` + 1 cycles after its beat and
at most 256 cycles after its age has reached ``timeout_ticks`` ticks. Its
response then waits for a response credit like any other. A
``timeout_prescale`` of 0 counts as 1, and a ``timeout_ticks`` of 0 turns the
timeout off.

A commit of new timeout settings applies at once to the requests already
outstanding. Their ages are kept in ticks, so a new ``timeout_ticks`` is
compared with the ticks that have passed since each beat arrived, and a new
``timeout_prescale`` changes only the length of the ticks still to come.

The age is held modulo 2\ :sup:`16` ticks and grows by at most 256 ticks
between two checks of a tag, so the port takes a ``timeout_ticks`` above
65,280 as 65,280. A request is then timed out before its age can wrap,
whatever the prescale. The register keeps the value written.

Port reset
~~~~~~~~~~

A port reset retires everything the port has accepted and brings the port
back with free tags and fresh credits, while the other ports keep running.
You request it with ``host_port_rst_i`` or with the port reset bit of the
port's ``HOST_CTRL`` register. Either request is latched, so a request of one
cycle runs the whole reset. The port registers ``host_port_rst_i`` before it
uses it, so the input takes effect one cycle after it is driven. Let ``t`` be
the earlier of the cycle after the first cycle in which ``host_port_rst_i``
is high and the first cycle in which the register request is high. The port
checks a request beat in the cycle after it arrives, so a beat given in
``t - 1`` is discarded without a protocol check and takes no part in the
reset. This is the cycle in which ``host_port_rst_i`` rises, or the cycle
before the register request rises. Response credits given in ``t - 1`` are
still accepted. A beat given in ``t - 2`` is checked in ``t - 1`` as usual,
even when ``host_port_rst_i`` is already high then. Every request beat given
before ``t - 1`` and accepted is an old request.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cycle
     - Port
   * - ``t``
     - Old requests are not answered after ``t``. A response that appears
       in ``t`` was decided before ``t`` and answers its request. A request
       beat or response credit given in ``t`` is discarded.
   * - ``t + 1`` until the port leaves
     - No request credit and no response. Request beats are discarded
       without protocol checks and response credits are ignored.
       ``host_port_rst_done_o`` is low from ``t + 1``.
   * - After the last old transaction is retired
     - ``host_port_rst_done_o`` rises and stays high until ``t + 1`` of
       the next port reset.
   * - The cycle after one in which done is high, the register request
       is low and ``host_port_rst_i`` was low in the cycle before
     - The port leaves reset and grants its first fresh request credit,
       so the credit comes at least one cycle after done.
   * - After leaving
     - One fresh request credit per cycle up to ``IngressDepth``.

Old requests are not answered after ``t``, neither during the reset nor
after it. A response that appears in ``t`` was decided before ``t`` and
answers its request. The reset wins over everything else of cycle ``t``, so
this holds also for a request whose timeout falls due in ``t`` and for a
response that would have appeared in ``t + 1``. The
port steps the generation of every tag at ``t + 1``, so an old response can
never match a new request that reuses the tag. When the port has left, you
may reuse every tag at once. You must drop the request credits you held at
``t``, including a credit pulse in ``t`` and the credit spent on a beat in
``t - 1``. The block holds no response credit
after ``t``, so you give fresh response credits from the cycle in which the
first fresh request credit arrives. ``host_port_rst_done_o`` and the
``HOST_STATUS`` bits (fatal, port reset active, port reset done) follow the
same timing.

The port stays in reset while ``host_port_rst_i`` is high or the active
``HOST_CTRL`` bit 8 is set, with ``host_port_rst_done_o`` high once the old
transactions are retired. After a register request you must therefore commit
bit 8 clear to let the port leave.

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
contents.

Old reads and writes still reach the error manager while the port retires.
An old write answered with an AXI error raises ``HF_EV_WR_ERR`` naming the
host, although no response is sent. An old read whose line needs correction
and whose R beat arrives from ``t`` on (in the fatal state, from the cycle in
which ``host_fatal_o`` rises) skips the corrector, one whose R beat arrived in
the 32 cycles before may skip it, and a read that skips it gives no
correction record, so it changes no count, raises no event, enters no
poison-list entry and leaves no demand scrub. An old read whose R beat
arrived earlier, and one answered with an AXI error, give their record as
usual. The same holds while the port is in the fatal state.

The targets under full traffic are that a port reset retires all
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

The line address is taken modulo 2\ :sup:`32`, so an extent slot past 1,023
wraps to slot 0 of the same subchannel. A window hits only while its valid bit
is set, and a size of 0 never hits. Software must keep the first
subchannel a multiple of the way count. The block does not check it, and it
forms the subchannel as ``first_subch | O[g+w-1:g]``, which equals the sum
above only under that rule. With another first subchannel two ways can land
on one subchannel, so two host lines of the window share a device line. The
firewall still checks the extent of that device line, so no other host's
data is reached.

A miss, or a hit whose subchannel is at or above ``NumSubch``, returns
``HF_ST_DECODE_ERR`` and raises no event.

The default map gives host ``h`` one window: base 0, 256 GB, 8 ways at
4 KB from subchannel 0, local extent base ``h * 128``. Its static partition
gives host ``h`` the extent slots ``h * 128`` to ``h * 128 + 127`` on every
subchannel with read and write permission, and no other host any permission
on them. The block runs in this map without any register write, and you
change the windows through the ``WIN_*`` registers and a commit.

An extent is free, owned by one host with read and write permission, shared
read-only by a set of hosts, or releasing. A read needs read permission and a
write needs write permission. A read or write without it, including a write
to a read-only share, is answered with ``HF_ST_PERM_ERR`` and no data, has no
effect on memory and is logged as a firewall violation. No data of an extent
ever leaves the block toward a host that has no permission on it.

Extent commands
~~~~~~~~~~~~~~~

In the default build you change the map at run time with extent commands.
You write the extent index ``{subchannel, slot}`` to ``EXT_TARGET``, the owner
or share mask to ``EXT_OWNER`` and the operation with its go bit to
``EXT_CMD``, then commit. The commit starts the command. The block runs one
command at a time.

================== ========================== =====================================
Command            Allowed when the extent is Effect
================== ========================== =====================================
Add (0)            free                       The owner gets read and write
                                              permission at once
Share (1)          free, and the mask names   Every host in the mask gets read
                   at least one host          permission at once
Release (2)        owned, shared or releasing Every permission is revoked at once,
                                              then the extent drains and is freed
================== ========================== =====================================

An add uses only the owner of ``EXT_OWNER`` and a share only its mask, and a
release uses neither. An add and a share also set the extent's key ID from
``EXT_CMD`` (see Inline encryption), and a release uses none. A command
that the extent's state does not allow, that names a subchannel the build
does not have or that carries the reserved operation 3 changes nothing. So
does an add that names a key ID other than 0 which is invalid or owned by
another host than the new owner, and a share that names an invalid key ID
other than 0. It ends with ``done`` and ``error`` set and logs an
``HF_EV_EXT_ERR`` event. When both the state and the key ID refuse a
command, ``why`` gives the key reason. A command committed while another
command is still busy, or during the partition load after ``rst_ni``, is refused. It
sets ``error``, leaves ``busy`` and any running command alone, and logs an
``HF_EV_EXT_ERR`` event. Poll ``busy`` before you commit the next command.

``busy`` is set two cycles after the access phase of the commit. A read of
``EXT_STATUS`` whose setup phase directly follows that access phase still
returns the status of the previous command, so leave one idle cycle before
you poll.

A release revokes the permission of every host in one cycle. The block then
waits until every memory access that the permitted hosts had allocated
before the revoke has completed. A read is complete when its data is in the
return buffer and a write when its B response has arrived, so a host that
takes no responses does not hold up the release. The extent is then free and
an ``HF_EV_EXT_DONE`` event names the hosts that had permission.

If the accesses have not completed ``RELEASE_TIMEOUT`` + 2 cycles after the
revoke, the release ends with ``done`` and ``timeout`` set, ``holders`` names
the hosts that still have accesses waiting, and an ``HF_EV_EXT_TIMEOUT``
event carries the same hosts. The extent then stays releasing and closed to
every host, because a late access of a holder could still reach memory. An
add or share of it is refused.

A release of a releasing extent runs the release again. It revokes nothing
new, waits for every memory access that the hosts which held the extent
have allocated and not completed when the retry starts, and then ends as the
first release does, freeing the extent or timing out. Its ``HF_EV_EXT_DONE``
event names the hosts that held the extent. To get back an extent that a
silent host holds, reset that host's port (see Port reset), wait for
``host_port_rst_done_o`` and release the extent again. A retry while a
holder still has accesses waiting times out again.

The block neither clears nor scrubs an extent when it is released or added.
A host that gets an extent through an add or share reads what the extent
held before, which is the data of its previous holders, poisoned lines
included. If that data must not reach the new host, software must clear the
extent, for example by having the new owner write every line before it
reads any.

``EXT_STATUS`` reads as follows.

=========== ========================================================================
Field       Meaning
=========== ========================================================================
``busy``    A command is running. Set when the commit is taken.
``done``    The last command that was taken has ended. Cleared when the next starts.
``error``   The last command was refused by the extent's state, or a command was
            refused because the block was busy. Cleared when a command is taken.
``timeout`` The last release timed out.
``holders`` Hosts that still had accesses waiting when the release timed out.
=========== ========================================================================

Every extent event carries the extent's subchannel in ``subch`` and
``{op, why, extent}`` in ``info[17:0]``, where ``why`` (3 bits) is 1 for an
invalid key ID, 2 for a key ID of another owner and 0 in every other case. The hosts field names the released
hosts for ``HF_EV_EXT_DONE`` and the holders for ``HF_EV_EXT_TIMEOUT``, and is
zero for ``HF_EV_EXT_ERR``.

Requests that meet a command
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request is checked against the permission once, in the cycle it would take
a tracker entry. The revoke applies to every request of the extent that has
not taken its entry yet, including one that has read its permission and is
stalled before the check.

* A request that took its entry before the revoke completes normally. A write
  lands in memory and gets ``HF_ST_OK``, and a read returns the data it finds,
  which no other host can have written because the extent is not handed on
  before the access completes.
* A request that had not taken its entry gets ``HF_ST_PERM_ERR`` with no
  data and has no effect. Because the requests of one host to one extent are
  checked in the order they were accepted, the refused requests are the
  last ones that host sent there.
* After an add or share, a request of a host with the new permission that is
  checked after the command's copy write is served. You must not send
  requests to an extent before its add has finished, because the point at
  which they are checked is not visible at the ports.

Without the extent manager (the minimal build) the static partition is all
there is. Commands are ignored, the status reads as zero and the register
block answers the extent registers with ``PSLVERR``.

Inline encryption
-----------------

With ``EncryptEn`` set, every line can be stored encrypted with XTS-AES-128
(IEEE 1619) under a key of the host that owns its extent. Encryption is set
per extent by a key ID. Key ID 0 stores lines in plaintext, and every extent
of the static partition has key ID 0, so the block runs unencrypted until
software loads a key and adds an extent under it. A build without
encryption (``EncryptEn`` is 0) stores every line in plaintext, reads
``BUILD`` bit 3 as 0, ignores the key ID field of ``EXT_CMD`` and answers
the key registers with ``PSLVERR``.

Note that both shipped builds of this version have ``EncryptEn`` at 0. The
cipher, tweak and key units exist and pass their unit tests, but they are not
yet connected in the block, so this section specifies the encryption build
that is being integrated.

Keys and key IDs
~~~~~~~~~~~~~~~~

The block has ``KeyIds`` (64) key IDs. Every key ID other than 0 holds a data
key K1, a tweak key K2, an owner host and a valid bit. After ``rst_ni`` every
key ID is invalid and holds no extent. You load and erase keys with key
commands and read the state of a key ID in ``KEY_INFO``. A key is never
readable through APB.

A key is 16 bytes. Key byte ``k`` is byte ``k`` of the AES key as FIPS 197
writes it (byte 0 first), and it goes into bits ``8(k mod 4)+7`` to
``8(k mod 4)`` of staging register ``KEY_K1_<k/4>`` or ``KEY_K2_<k/4>``.

Every extent has a key ID, which the add or share command that gives it out
sets from ``EXT_CMD`` bits [13:8]. An add may name key ID 0 or a valid key ID
whose owner is the new owner. A share may name key ID 0 or any valid key ID,
because a shared extent is read with the key its data was written with. Any
other key ID refuses the command (see Extent commands). The key ID stays with
the extent until its release completes.

Each line of a keyed extent is one XTS data unit of four 16-byte blocks.
Block ``j`` holds bytes ``16j`` to ``16j+15`` of the line (data bits
``128j+127`` to ``128j``), byte ``16j`` first into the AES state. The tweak
of a line is the 128-bit little-endian value ``s * 2^32 + line``, where ``s``
is its subchannel and ``line`` its subchannel line address, so a line has one
tweak whichever host or window reaches it. With
``T0 = AES-Enc(K2, tweak)`` and ``T(j+1) = T(j) * alpha`` in GF(2\ :sup:`128`)
as in IEEE 1619 (shift the little-endian value left by one and XOR 0x87 into
byte 0 when bit 127 falls out), block ``j`` is stored as
``C(j) = AES-Enc(K1, P(j) xor T(j)) xor T(j)``.

Key commands
~~~~~~~~~~~~

A key command runs on the extent manager's command path, so key and extent
commands never overlap. You write K1 and K2 to the write-only staging
registers ``KEY_K1_0`` to ``KEY_K2_3``, the key ID and owner to
``KEY_TARGET`` and the operation with its go bit to ``KEY_CMD``, then commit.
The commit starts the command and clears all eight staging registers,
whether the command is taken or refused, so a key stays in the staging
registers only until the commit that uses it. A commit without the go bit of
``KEY_CMD`` leaves them alone. Staging writes after the commit do not change
a running load.

============ ===================================================================
Command      Effect
============ ===================================================================
Load (0)     K1 and K2 are taken from the staging registers, the owner from
             ``KEY_TARGET``, and the key ID becomes valid. A valid key ID
             that no extent holds may be loaded again with new keys.
Erase (1)    The keys of the key ID are zeroed and it becomes invalid. An
             erase of an invalid key ID is carried out and changes nothing.
============ ===================================================================

A command is refused, changes nothing and ends with ``error`` set and the
reason in ``KEY_STATUS`` when:

===================== ==== =====================================================
Reason                Code Case
===================== ==== =====================================================
``HF_KEY_WHY_ZERO``   1    The command names key ID 0
``HF_KEY_WHY_IN_USE`` 2    An extent holds the key ID (its count in
                           ``KEY_INFO`` is not zero), releasing extents
                           included
``HF_KEY_WHY_BUSY``   3    Another extent or key command is running, the
                           partition load after ``rst_ni`` has not ended, or
                           the same commit also starts an extent command
                           (which runs)
``HF_KEY_WHY_OWNER``  4    A load names an owner at or above ``NumHosts``
===================== ==== =====================================================

When several reasons apply, ``HF_KEY_WHY_BUSY`` is given first and otherwise
the lowest code. A refusal for ``HF_KEY_WHY_BUSY`` sets ``error`` only and
leaves ``done``, the running command and the busy bits alone. Any other
refusal, like a command that is carried out, ends with ``done`` set, and
``error`` set for a refusal. Extent commands leave ``KEY_STATUS`` alone.
``KEY_INFO[0]`` always reads 0, because key ID 0 holds no key and its
extents are not counted. An erase clears the owner in ``KEY_INFO``. A command that passes these checks waits until no access of the
key ID is in flight in any subchannel (see Requests that meet a key command),
then writes the key ID into every subchannel's copy and ends with ``done``
set. The wait is bounded by the reads of the key ID still behind the
correctors. ``busy`` of both ``KEY_STATUS`` and ``EXT_STATUS`` is set while
any key or extent command runs, two cycles after the access phase of the
commit as for extent commands, and an extent command committed while a key
command is busy is refused as busy.

Every key command that is taken or refused raises one ``HF_EV_KEY_CMD``
event. Its ``info`` holds the key ID in bits [5:0], the operation in bit 8 and
the reason in bits [14:12] (0 when carried out), and ``hosts`` names the owner
of a load that was carried out and is zero otherwise.

Requests that meet a key command
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A key command changes a key ID only when no extent holds it, so no host can
send an access that uses it while it changes. Accesses of released extents
can still be in flight. A read that needed correction, for example, is
decrypted only when it leaves the corrector, which can be after its release
has completed. Each subchannel counts the keyed accesses it has issued that
have not passed their last use of the key: a write until its data has been
encrypted, a read until its data has been decrypted, its line has been found
uncorrectable or poisoned, or its data has been discarded by a port reset.
A key command changes no copy until every count of its key ID is zero, and
an access therefore always uses the keys that were valid when it passed the
firewall. Accesses of other key IDs run on during a key command.

Memory contents
~~~~~~~~~~~~~~~

A write to an extent of key ID ``k`` other than 0 puts the ciphertext of the
line under the keys of ``k`` on AXI: ``WDATA`` is ``C`` for the plaintext
line ``P`` that the host wrote, or for the merged line of a partial write.
``WUSER`` carries the check bytes of ``C`` as for any line, and error
injection acts on the encoded ciphertext. A line of an extent with key ID 0
is written in plaintext as before.

The error correction code, the poison marking, the poison list, scrubbing,
sparing and error injection see the stored line only, so they act on
ciphertext exactly as on plaintext. A scrub or sparing write-back copies the
stored ciphertext and is never decrypted.

The block neither erases nor re-encrypts an extent at a release or an add.
An extent that is released and added again under another key ID reads back,
for every line written under a key, as that ciphertext decrypted under the
new key ID's keys, or as the ciphertext itself under key ID 0. A line written
under key ID 0 stays in plaintext and is read as such under key ID 0, or
decrypted under a key. Software that moves extents between hosts must
therefore give every host a key ID or have the new owner write every line
before it reads any.

Reads and partial writes of keyed lines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A host read of a keyed line returns the plaintext, decrypted from the line
as stored or as corrected. An uncorrectable line, a poisoned line and a line
with an AXI read error are not decrypted and return ``HF_ST_OK`` with
``poison`` and unspecified data, as for key ID 0.

A partial write of a keyed line reads the line, corrects and decrypts it,
merges the host's bytes into the plaintext and writes back the ciphertext of
the merged line under the same key ID and tweak. If the old line is
uncorrectable, poisoned or read with an AXI error, the host's bytes are
merged over the line as it was received, that line is encrypted under the
key ID and written with the poison marking, so it stays poisoned. Reads of a
shared keyed extent use the keys of the extent's key ID, whichever key ID
the reading host owns.

Latency
~~~~~~~

An unloaded read of a clean keyed line has its response at the port at most
24 cycles after the request is accepted, not counting the cycles from its AR
to its R, and a corrected keyed line at most 68 cycles. Lines of key ID 0
keep the figures of the first release (20 and 68 cycles). A write is
encrypted between the write buffer and the encoder, which adds at most 16
cycles from its issue to its AW and W. ``make test-top`` measures these
figures.

Ordering and outcomes
---------------------

Requests of one host to one line take effect in the order the host port
accepted them. A read returns the data of the host's last earlier write to
that line, merged with any earlier partial writes. Requests of one host to
different lines, and requests of different hosts, have no order, and
responses return in any order. Match responses to requests by tag. A line is
one subchannel line, so two host addresses that decode to the same line
through different windows are the same line.

Requests of two hosts meet on one line only when both hosts have permission
on its extent. Write permission goes to one owner at a time, so they meet
only as readers of a shared read-only extent, where no write takes effect,
or across an extent command. A release ends only after every access that the
old holders allocated has completed, and until then the extent cannot be
added or shared again. The accesses of an old holder and of a new holder
therefore never overlap on memory, and the new holder reads what the old
holders left (see Extent commands).

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Two hosts read a shared read-only line
     - Both get the stored data
   * - A host writes a shared read-only line
     - ``HF_ST_PERM_ERR``, no effect
   * - A host touches an extent it does not own
     - ``HF_ST_PERM_ERR``, no effect
   * - Hosts read a shared extent whose former owner wrote it
     - The share can only be made after the release has drained every
       write of the owner, so every reader sees those writes
   * - A request meets the release of its extent
     - Served if it took its tracker entry before the revoke, otherwise
       ``HF_ST_PERM_ERR`` with no effect
   * - Full or partial write with ``poison`` set
     - ``HF_ST_OK``, and later reads return ``poison`` for the whole line
   * - Partial write to a poisoned or uncorrectable line
     - ``HF_ST_OK``, and the line stays poisoned
   * - Partial write whose merge read gets an AXI read error
     - ``HF_ST_OK``, and the line is written poisoned
   * - Full write to a poisoned line
     - Later reads return the new data. A poison-list entry of the line
       stays (see Poison list)
   * - Read of a line with a correctable error
     - ``HF_ST_OK`` with the corrected data, ``poison`` low
   * - Read of an uncorrectable line
     - ``HF_ST_OK`` with ``poison``
   * - AXI read error response
     - ``HF_ST_OK`` with ``poison``
   * - AXI write error response to a write or to the write-back of a
       partial write
     - ``HF_ST_MEM_ERR`` and an ``HF_EV_WR_ERR`` event, line contents
       unspecified
   * - A scrub or sparing pass meets a host write to the same line
     - The host write lands before or after the pass's read and
       write-back, never between, and is never overwritten by older data
   * - A host read meets a scrub of the same line
     - Either order is allowed. The read is served before the scrub's read
       or after its write-back, never between, and returns the same data
       in both. A read after the write-back finds the line as the scrub
       left it, so it raises no event for an error that the scrub corrected
       or marked as poison.
   * - A host request meets a sparing line
     - Waits until the line's write-back has completed. It then reads or
       writes the line in the layout the completion left (see Sparing)
   * - A scrub meets a sparing line
     - Waits like a host request, or ends with no read and no write-back
       once the line's sparing write-back has completed (see Scrubbing)
   * - Port reset meets the port's own requests in flight
     - See Port reset. No old request is answered, and each old write is
       stored whole or not at all
   * - A commit meets requests in flight
     - See Shadow, active copy and commit

A line is correctable when the decoder of the error correction code
specification (Failure rules and results) decodes it: up to 8 wrong symbols
anywhere in the line on a rank without a failed device, which covers every
pattern on one x4 device, and with a failed device up to 4 wrong symbols
besides that device. Any other line is returned with ``poison``, never with a
partial correction. A corrected read returns at most 48 cycles later than a
clean one, and responses to one host from one subchannel keep their R
arrival order. An unloaded read of a clean line has its response at the port
at most 20 cycles after the request is accepted, not counting the cycles
from its AR to its R. ``make test-top`` measures both figures.

Subchannel ports
----------------

Each subchannel port is an AXI4 manager with 512-bit data and a 128-bit
WUSER and RUSER field. Every signal is a vector with one element per
subchannel, and ``[s]`` names the element of subchannel ``s``.

========================== === ===== ==========================
Signal                     Dir Width Meaning
========================== === ===== ==========================
``axi_aw_valid_o[s]``      out 1     AWVALID
``axi_aw_o[s]``            out 59    AW payload (``hf_axi_ax_t``)
``axi_aw_ready_i[s]``      in  1     AWREADY
``axi_w_valid_o[s]``       out 1     WVALID
``axi_w_o[s]``             out 705   W payload (``hf_axi_w_t``)
``axi_w_ready_i[s]``       in  1     WREADY
``axi_b_valid_i[s]``       in  1     BVALID
``axi_b_i[s]``             in  10    B payload (``hf_axi_b_t``)
``axi_b_ready_o[s]``       out 1     BREADY
``axi_ar_valid_o[s]``      out 1     ARVALID
``axi_ar_o[s]``            out 59    AR payload (``hf_axi_ax_t``)
``axi_ar_ready_i[s]``      in  1     ARREADY
``axi_r_valid_i[s]``       in  1     RVALID
``axi_r_i[s]``             in  651   R payload (``hf_axi_r_t``)
``axi_r_ready_o[s]``       out 1     RREADY
========================== === ===== ==========================

The payload structs are defined in ``hf_pkg``. Their fields are listed here
from the most significant end.

=========== ========= ===== =====================================================
Struct      Field     Bits  Use
=========== ========= ===== =====================================================
hf_axi_ax_t ``id``    8     AWID or ARID. ARID is a read context (0 to 127),
                            AWID a write context (0 to 63). An ID is reused
                            only after its response. The ranges of each kind
                            of command are given below.
hf_axi_ax_t ``addr``  38    AWADDR or ARADDR, the subchannel line address
                            times 64
hf_axi_ax_t ``len``   8     AxLEN, always 0 (one beat)
hf_axi_ax_t ``size``  3     AxSIZE, always 6 (64 B)
hf_axi_ax_t ``burst`` 2     AxBURST, always INCR (1)
hf_axi_w_t  ``data``  512   WDATA, data byte ``i`` in bits ``8i+7`` to ``8i``
hf_axi_w_t  ``strb``  64    WSTRB, always all ones
hf_axi_w_t  ``user``  128   WUSER, check byte ``j`` in bits ``8j+7`` to ``8j``
hf_axi_w_t  ``last``  1     WLAST, always 1
hf_axi_b_t  ``id``    8     BID
hf_axi_b_t  ``resp``  2     BRESP
hf_axi_r_t  ``id``    8     RID
hf_axi_r_t  ``data``  512   RDATA, laid out as WDATA
hf_axi_r_t  ``user``  128   RUSER, laid out as WUSER
hf_axi_r_t  ``resp``  2     RRESP
hf_axi_r_t  ``last``  1     RLAST, which must be 1
=========== ========= ===== =====================================================

AW, W and AR hold their valid and payload stable until ready. The W beat of a
write is queued together with its AW, but the two channels hand over on their
own, so a W beat can be taken before, with or after its AW. W beats always
follow the order of their AWs. The memory must answer with a BID or RID that
names a command still outstanding on that port, with the upper ID bits zero
and RLAST set. OKAY (0) is the only success response. Every other BRESP or
RRESP value, EXOKAY included, is treated as an error with the outcomes given
under Ordering and outcomes.

The ID of a command tells you which sequence it belongs to. The top
``RdCtxRsv`` read contexts and the top ``WrCtxRsv`` write contexts of every
subchannel are kept for the scrubber and the sparing engine, and host
traffic never uses them. With the shipped sizes the ranges are these:

================================================ ========== ==========
Command                                          ARID       AWID
================================================ ========== ==========
Host read                                        0 to 119
Read of a partial write (merge read)             0 to 119
Host full write                                             0 to 55
Write-back of a partial write                               0 to 55
Patrol or demand scrub read                      120 to 127
Scrub write-back (correction or poison marking)             56 to 63
Sparing read                                     120 to 127
Sparing write-back                                          56 to 63
================================================ ========== ==========

In general a host command uses an ID below ``RdCtx`` minus ``RdCtxRsv``
(ARID) or ``WrCtx`` minus ``WrCtxRsv`` (AWID), and a scrub or sparing
command an ID at or above it. A write-back uses the AWID its sequence took
with its read, so it is in the same group as the read. The scrub and sparing
IDs are not told apart from each other, and neither are a host read and a
merge read. The minimal build never uses the top ranges.

The block keeps ``axi_b_ready_o`` high. ``axi_r_ready_o`` can drop for a
few cycles while lines that need correction are returned, and for longer
when they arrive faster than one every 4 cycles. The memory must then hold R
as AXI requires. The block may have up to 128 reads and 64 writes
outstanding on one port, and the memory may answer them in any order.
Commands with different IDs have no order, because the block never has two
commands outstanding on one line when one of them is a write.

Every line is stored as an RS(80,64) codeword with data byte ``i`` in WDATA
byte ``i`` and check byte ``j`` in WUSER byte ``j``. Device ``d`` of the
addressed rank holds codeword bytes ``8d`` to ``8d+7``: devices 0 to 7 the
data bytes and devices 8 and 9 the check bytes. The rank is
``line[31:30]``. A poisoned line is written with its check bytes XORed with
the poison marking, 16 bytes of ``0x5a``. The code, the remainder and the
layouts of a failed or spared device are defined in the error correction
code specification.

Error reporting
---------------

The error manager counts errors per DRAM device, marks a failing device, keeps
a list of poisoned lines and reports events through a queue and the MSI port.
You read its state through the register block (``DEV_CORR``, ``DEV_UNCORR``,
``RANK_STATE``, ``POISON_*`` and ``EVQ_*``). It takes the correction records of
every subchannel, the write error responses of host writes, the firewall
violations and the events of the extent manager and the sparing engine.

Correction records
~~~~~~~~~~~~~~~~~~

A subchannel sends a record for every line read that needed the corrector,
was uncorrectable or was answered with an AXI read error. The read is a host
read, the read of a partial write (merge read), a scrub read or a sparing
read. A scrub read taken from the demand queue is a demand scrub, and every
other scrub read is a patrol read (see Scrubbing).

Each detection of an error on a line counts once. Host, merge, patrol and
sparing reads detect the errors they find. A demand scrub re-reads a line
whose host read has already been reported, so its record changes no count,
bucket or line counter and raises no event, whatever it finds. A line that was
corrected by its host read and has become uncorrectable by its demand scrub is
therefore counted as corrected only. A demand scrub only enters an
uncorrectable line or a line read with an AXI error in the poison list,
because the scrub writes such a line back with the poison marking. This entry
is skipped like any repeat of the last entry when it follows the host read's
own entry.

=================== ============ ================ ============== ==========
Record of           Device       ``CORR_LINES``,  Poison list    Event
                    counts and   ``UNCORR_LINES``
                    buckets
=================== ============ ================ ============== ==========
Host read           yes          yes              yes            yes
Merge read          yes          yes              yes            yes
Patrol read         yes          yes              yes            yes
Sparing read        yes          yes              yes            yes
Demand scrub        no           no               yes            no
=================== ============ ================ ============== ==========

The poison list column applies to uncorrectable lines and AXI read errors
only. The tables below give the effect of each record that counts. A demand
scrub's record of a corrected line is not queued in the error manager at all.
Its record of an uncorrectable line or an AXI read error is queued, and if
it finds the subchannel's input queue full it is lost without a count in
the overflow record, because it has no event.

Devices and counts
~~~~~~~~~~~~~~~~~~

Device ``d`` of rank ``r`` on subchannel ``s`` has the index ``40 s + 10 r +
d``, 320 devices in the default build. Each device has three 16-bit counts
that saturate at 65,535 and are cleared only by ``rst_ni``. The table gives
the effect of a record that counts, which is every record except that of a
demand scrub.

============================= ===================================================
Line reported                 Effect on the counts
============================= ===================================================
Corrected                     Each device with corrected symbols adds them to
                              its corrected count and to its bucket.
Corrected, failed group only  The corrected counts grow as above, no bucket
                              grows and no event is raised. This is a line
                              whose corrections all lie on the failed device's
                              group.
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

Each uncorrectable line and each line read with an AXI error is entered in
the poison list with its subchannel, in the order the error manager takes the
records. A line equal (subchannel and line address) to the most
recently entered one is not entered again. An older entry for the same line
is not searched for, so the list can hold duplicates.

The list is a log, and a later full or partial write of a listed line leaves
its entry in place. A read whose remainder is exactly the poison marking (a
line written with ``poison`` or rewritten poisoned by a merge, scrub or
sparing write-back) returns ``poison`` without a correction record, so it
enters nothing in the list and raises no event.

The list holds 256 entries and is cleared only by ``rst_ni``. The entry that
fills it raises ``HF_EV_POISON_FULL`` once (``info`` is 256). From then on
``POISON_STATUS`` bit 16 (full) stays set and new lines are not
entered, while their events are still raised.

Events
~~~~~~

An event record is an ``hf_pkg::hf_event_t`` with the fields ``kind`` (4
bits), ``subch`` (3), ``rank`` (2), ``dev`` (4), ``hosts`` (8) and ``info``
(32), placed in ``EVQ_HEAD0`` and ``EVQ_HEAD1`` as the register table gives.
Fields that a kind does not use are zero unless the table says otherwise.

===================== ==== ======= ======= =============== ============ =============
Kind                  Code subch   rank    dev             hosts        info
===================== ==== ======= ======= =============== ============ =============
``HF_EV_CORRECTED``   0    s       line    most corrected  requester    line address
                                   31:30   symbols [#]_    [#hosts]_
``HF_EV_UNCORR``      1    s       line    15              requester    line address
                                   31:30                   [#hosts]_
``HF_EV_RD_ERR``      2    s       line    15              requester    line address
                                   31:30                   [#hosts]_
``HF_EV_WR_ERR``      3    s       0       0               requester    0
                                                           [#hosts]_
``HF_EV_FIREWALL``    4    target  line    1 for a write,  violating    line address
                                   31:30   0 for a read    host
                                                           [#hosts]_
``HF_EV_DEV_FAILED``  5    s       r       marked device   0            bucket
``HF_EV_DEV_REFUSED`` 6    s       r       refused device  0            bucket
``HF_EV_SPARE_DONE``  7    s       r       failed device   0            watermark
                                                                        reached
``HF_EV_SPARE_ERR``   8    s       r       failed device   0            line address
``HF_EV_EXT_DONE``    9    extent  0       0               released     op and
                                                           hosts        extent [#]_
``HF_EV_EXT_ERR``     10   extent  0       0               0            op and
                                                                        extent
``HF_EV_EXT_TIMEOUT`` 11   extent  0       0               holders      op and
                                                                        extent
``HF_EV_POISON_FULL`` 12   0       0       15              0            256
``HF_EV_SPARE_STOP``  13   s       r       failed device   0            line given up
``HF_EV_KEY_CMD``     14   0       0       0               owner of a   key ID, op
                                                           load         and reason
``HF_EV_OVERFLOW``    15   0       0       0               lost events  group counts
===================== ==== ======= ======= =============== ============ =============

.. [#] The lowest device on a tie, and 15 when no device has a count.
.. [#hosts] One bit per host. It names the host of the request for host
   reads, writes and read-modify-writes and the violating host of a
   firewall event, and it is zero for patrol and sparing reads.
.. [#] ``info[17:0]`` is ``{op, why, extent}`` (see Extent commands).

Every correction record, write error, violation and unit event gives one
event, with two exceptions. A demand scrub's record raises none, as stated
under Correction records. A corrected line whose corrections all lie on the
failed device's group raises no ``HF_EV_CORRECTED``, because once a device is
marked every read of its rank, and every line that sparing re-encodes, would
queue such an event with nothing new in it. A record's own event is queued
before any marking event it causes, and ``HF_EV_POISON_FULL`` follows the
event of the line that filled the list, if that line raised one. Events from different sources have
no order.

Event queue and overflow
~~~~~~~~~~~~~~~~~~~~~~~~

The queue holds 64 records: stored events and overflow records.
``EVQ_STATUS[6:0]`` counts both, and ``EVQ_STATUS`` bit 8 is set while an
overflow record is at the head. You read the head record in ``EVQ_HEAD0``
(``info``) and ``EVQ_HEAD1`` (the other fields, and bit 31 set while the queue
is not empty), and remove it by writing 1 to ``EVQ_POP`` bit 0. A write with
bit 0 clear does nothing, and a pop of an empty queue is ignored. While the
queue is empty, bit 31 is clear and the two words read as an overflow record
(kind 15) that holds the input losses not yet placed in a record. With no such losses the counts are zero, so ``EVQ_HEAD0``
reads 0 and ``EVQ_HEAD1`` reads 0x0000000F, as after reset.

An event is lost when it finds the store full, or when its source's input
queue is full. The store holds 63 events, or 62 while a closed overflow
record waits at the head. The error manager takes one item a cycle and one
cycle per device update, and each subchannel has room for four waiting
records and every other source for two. A corrected line takes one update for each device
with corrected symbols, and an uncorrectable line takes one update, because
every device of a rank carries the same uncorrectable count. Counts of a
record lost at the input are lost as well. Lost events are counted as follows:

* An event that finds the store full opens an overflow record behind the
  stored events and is counted in it.
* Events lost at the input are counted at once. They open the overflow record
  at the next event that finds the store full, or when the error manager has
  nothing left to process, whichever comes first. Stored events keep arriving
  until then.
* While the overflow record is open, every new event is counted in it and
  none is stored, so the stored records and the overflow record stay in the
  order of the losses.
* When the open record reaches the head, it is closed and its counts stop
  changing, so the record you read in ``EVQ_HEAD0`` and ``EVQ_HEAD1`` is the
  one that ``EVQ_POP`` removes. New events are stored behind it from that
  cycle on, and later losses open a new record behind them.
* A pop of an open record, which can only happen in the cycle it reaches the
  head, restarts the counts from zero, and an event in the same cycle is
  stored. Otherwise a pop does not make room for an event of the same cycle.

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
6     ``HF_EV_SPARE_DONE``, ``HF_EV_SPARE_ERR``, ``HF_EV_SPARE_STOP``
7     ``HF_EV_EXT_DONE``, ``HF_EV_EXT_ERR``, ``HF_EV_EXT_TIMEOUT`` and
      every other kind
===== ==============================================================

Reading counts and the poison list
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``DEV_CORR``, ``DEV_UNCORR``, ``POISON_LINE`` and ``POISON_INFO`` are kept in
RAM. The register block starts the RAM read in the APB setup phase and returns
the word in the access phase, so these registers complete like every other
register. An entry of the poison list at or above the entry count
(``POISON_STATUS[8:0]``) reads as zero, valid bit included. A count read
returns every update made before the setup phase. During the 320 cycles after
``rst_ni`` in which the counts are cleared, count reads return zero, and
records wait in the input queues.

Register port
-------------

The register port follows APB3 with a 16-bit byte address and 32-bit data on
``clk_i``.

=================== === ===== ===========================================
Signal              Dir Width Meaning
=================== === ===== ===========================================
``apb_psel_i``      in  1     PSEL
``apb_penable_i``   in  1     PENABLE
``apb_pwrite_i``    in  1     PWRITE
``apb_paddr_i``     in  16    PADDR, byte address
``apb_pwdata_i``    in  32    PWDATA
``apb_prdata_o``    out 32    PRDATA, valid in the access phase of a read
``apb_pready_o``    out 1     PREADY, always high
``apb_pslverr_o``   out 1     PSLVERR, high only in an access phase
=================== === ===== ===========================================

Every access completes in its access phase, so an access takes exactly two
cycles and the next setup phase may follow at once. A read returns the value
the register had in the cycle of its setup phase. A write takes effect at the
end of its access phase, so a read whose setup phase follows it returns the
new value. Every register is 32 bits wide at a 4-byte aligned offset. The C
header ``sw/include/hf_pmc_regs.h`` gives every offset and field below and
the reset value of every writable register, and software should take them
from it. The reset values of the status registers are given in this document
only.

Access rules
~~~~~~~~~~~~

====================== ============================================= ============================
Kind                   Write                                         Read
====================== ============================================= ============================
CFG                    Sets the shadow copy                          Returns the shadow copy
RO                     ``PSLVERR``, no effect                        Live status
WO                     Acts as the table states                      ``PSLVERR``, zero
Unmapped               ``PSLVERR``, no effect                        ``PSLVERR``, zero
Unit left out of build ``PSLVERR``, no effect                        ``PSLVERR``, zero
====================== ============================================= ============================

An address is unmapped when no register of the build sits there. This
includes addresses that are not 4-byte aligned, hosts at or above
``NumHosts``, subchannels at or above ``NumSubch``, devices at or above
``40 * NumSubch`` and poison-list entries at or above 256. Bits that a
register does not define read as zero and are ignored on write.

Shadow, active copy and commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every CFG register has a shadow copy and an active copy, and only the active
copy drives the block. You write the shadow copies in any order and then
write 1 to ``COMMIT`` bit 0. At the end of that access phase every shadow is
copied to its active copy in the same cycle. A write of 0 to ``COMMIT`` does
nothing. After reset both copies hold the reset values in the table, which
are the settings the block runs with when you never write a register.

Traffic sees either every old or every new setting, never a mix. A request is
decoded by the windows active in the cycle it reaches the decoder. A request
that is accepted at a host port after the commit's access phase is decoded by
the new windows. Requests still ahead of the decoder at the commit may use
either map, but each one uses one map as a whole, and the requests of one
host are decoded in the order they were accepted. Once one of them uses the
new map, every later one does too. Commit a change of windows only between
extents a host owns, because a request already decoded by the old map still
completes on the old line.

The other settings act on work in progress as follows:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Effect of a commit on work in progress
   * - ``CLASS_WEIGHT``, QoS class
     - Used from the next grant of each scheduler
   * - ``CTX_CAP``
     - Compared with the contexts each host holds whenever it issues. A
       lower cap takes no context back.
   * - ``TIMEOUT_PRESCALE``, ``TIMEOUT_TICKS``
     - Apply to outstanding requests at once (see Timeouts)
   * - ``BUCKET_THRESHOLD``, ``LEAK_PERIOD``
     - See Devices and counts and Failed devices
   * - ``SCRUB_CTRL``, ``SCRUB_INTERVAL``
     - See Scrubbing
   * - ``SPARE_CTRL``, ``SPARE_LIMIT``, ``SPARE_RETRY``
     - A running rank keeps the limit and retry count it started with
       (see Sparing)
   * - ``RELEASE_TIMEOUT``
     - Compared in every cycle with the cycles that a running release
       has waited, so it applies to that release at once
   * - ``MSI_CTRL``, ``MSI_DATA``
     - See Interrupt port
   * - ``INJ_*``
     - See Error injection
   * - ``HOST_CTRL`` reset and drain
     - See Port reset

Four active bits change without a commit:

* ``EXT_CMD`` go: a commit with go set starts the extent command with the
  committed ``EXT_TARGET``, ``EXT_OWNER`` and ``EXT_CMD`` in the next cycle,
  and clears go in both copies. Each such commit starts exactly one command.
* ``KEY_CMD`` go: a commit with go set starts the key command with the
  committed ``KEY_TARGET`` and ``KEY_CMD`` and the staging registers in the
  next cycle, clears go in both copies and clears the staging registers.
  Each such commit starts exactly one command, which is refused as busy if
  the same commit has ``EXT_CMD`` go set.
* ``SPARE_CTRL`` restart: a commit with restart set requests, in the next
  cycle, a restart of every rank that is stopped at that moment, and clears
  restart in both copies. Each such commit makes exactly one request.
* ``INJ_CTRL`` enable with once set: the first matching write clears the
  active enable and sets ``INJ_STATUS``. The shadow keeps its enable bit, so
  the next commit arms the injection again unless you clear the bit first.
  Every commit clears ``INJ_STATUS``, and a commit in the cycle of the
  matching write wins over it.

Registers
~~~~~~~~~

The offsets are byte addresses. ``s`` is a subchannel, ``r`` a rank, ``h`` a
host, ``w`` a window, ``d`` a device numbered ``40 s + 10 r + device`` and
``i`` a poison-list entry. Reset values are those of the shipped builds with
eight hosts and eight subchannels. The minimal build leaves out the registers
marked scrubber, sparing, extent manager and encryption.

.. list-table::
   :header-rows: 1
   :widths: 14 16 10 12 48

   * - Offset
     - Name
     - Kind
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x48465043
     -
   * - 0x0004
     - ``BUILD``
     - RO
     - 0x10080807 (minimal 0x10080800)
     - [0] scrubber, [1] sparing engine, [2] extent manager, [3] inline
       encryption, [11:8] hosts,
       [19:16] subchannels, [27:24] minor and [31:28] major version (1.0)
   * - 0x0008
     - ``COMMIT``
     - WO
     - none
     - [0] copy every shadow to its active copy
   * - 0x0010
     - ``CLASS_WEIGHT``
     - CFG
     - 0x00008421
     - [4c+3:4c] weight of QoS class c
   * - 0x0014
     - ``CTX_CAP``
     - CFG
     - 0x00100020
     - [7:0] read contexts per host per subchannel, [22:16] write contexts
   * - 0x0018
     - ``TIMEOUT_PRESCALE``
     - CFG
     - 0x00000100
     - [15:0] cycles per timeout tick
   * - 0x001C
     - ``TIMEOUT_TICKS``
     - CFG
     - 0x000000FF
     - [15:0] ticks before a request times out
   * - 0x0020
     - ``BUCKET_THRESHOLD``
     - CFG
     - 0x00000040
     - [15:0] leaky-bucket level that marks a device failed
   * - 0x0024
     - ``LEAK_PERIOD``
     - CFG
     - 0x00001000
     - [23:0] cycles per leak step
   * - 0x0028
     - ``SCRUB_CTRL``
     - CFG, scrubber
     - 0x00000000
     - [0] patrol enable
   * - 0x002C
     - ``SCRUB_INTERVAL``
     - CFG, scrubber
     - 0x00010000
     - [23:0] cycles between patrol reads per subchannel
   * - 0x0030
     - ``SPARE_CTRL``
     - CFG, sparing
     - 0x00000001
     - [0] start sparing when a device is marked failed, [31] restart every
       stopped rank at the commit
   * - 0x0034
     - ``RELEASE_TIMEOUT``
     - CFG, extent manager
     - 0x00010000
     - [23:0] cycles a release may take
   * - 0x0038
     - ``MSI_CTRL``
     - CFG
     - 0x00000001
     - [0] enable
   * - 0x003C
     - ``MSI_DATA``
     - CFG
     - 0x00000000
     - [31:0] message data
   * - 0x0040
     - ``INJ_CTRL``
     - CFG
     - 0x00000000
     - [0] enable, [1] once, [6:4] subchannel, [9:8] rank, [15:12] device
   * - 0x0044
     - ``INJ_PATTERN_LO``
     - CFG
     - 0x00000000
     - pattern [31:0]
   * - 0x0048
     - ``INJ_PATTERN_HI``
     - CFG
     - 0x00000000
     - pattern [63:32]
   * - 0x004C
     - ``INJ_STATUS``
     - RO
     - 0x00000000
     - [0] a once-injection has fired since the last commit
   * - 0x0050
     - ``EXT_TARGET``
     - CFG, extent manager
     - 0x00000000
     - [12:0] extent index {subchannel, slot}
   * - 0x0054
     - ``EXT_OWNER``
     - CFG, extent manager
     - 0x00000000
     - [2:0] owner, [15:8] share mask
   * - 0x0058
     - ``EXT_CMD``
     - CFG, extent manager
     - 0x00000000
     - [1:0] operation (0 add, 1 share, 2 release), [13:8] key ID of an add
       or share (encryption, reads as zero without it), [31] go
   * - 0x005C
     - ``EXT_STATUS``
     - RO, extent manager
     - 0x00000000
     - [0] busy, [1] done, [2] error, [3] timeout, [15:8] hosts holding the
       extent
   * - 0x0060
     - ``EVQ_STATUS``
     - RO
     - 0x00000000
     - [6:0] records queued, [8] the head is an overflow record
   * - 0x0064
     - ``EVQ_HEAD0``
     - RO
     - 0x00000000
     - [31:0] information word of the head record
   * - 0x0068
     - ``EVQ_HEAD1``
     - RO
     - 0x0000000F
     - [3:0] kind, [6:4] subchannel, [9:8] rank, [15:12] device, [23:16]
       hosts, [31] valid
   * - 0x006C
     - ``EVQ_POP``
     - WO
     - none
     - [0] remove the head record
   * - 0x0070
     - ``POISON_STATUS``
     - RO
     - 0x00000000
     - [8:0] entries, [16] full
   * - 0x0074
     - ``SPARE_LIMIT``
     - CFG, sparing
     - 0x3FFFFFFF
     - [29:0] last line of a rank to re-encode, all ones for the whole rank
   * - 0x0078
     - ``SPARE_RETRY``
     - CFG, sparing
     - 0x0000000F
     - [7:0] retries of a line's write-back before the pass stops
   * - 0x0080 + 4s
     - ``CORR_LINES[s]``
     - RO
     - 0
     - [31:0] lines corrected on subchannel s
   * - 0x00A0 + 4s
     - ``UNCORR_LINES[s]``
     - RO
     - 0
     - [31:0] lines found uncorrectable on subchannel s
   * - 0x0400 + 4(4s+r)
     - ``RANK_STATE[s][r]``
     - RO
     - 0x00000000
     - [0] failed, [7:4] failed device, [8] spared, [9] sparing running,
       [10] sparing stopped at the retry limit, [23:16] sparing window
       (zero without the sparing engine)
   * - 0x0480 + 4(4s+r)
     - ``SPARE_MARK[s][r]``
     - RO, sparing
     - 0x00000000
     - [29:0] watermark, the lines of the rank below it are spared
   * - 0x0600 + 4s
     - ``SCRUB_POS[s]``
     - RO, scrubber
     - 0
     - [31:0] next patrol line of subchannel s
   * - 0x0620 + 4s
     - ``SCRUB_DONE[s]``
     - RO, scrubber
     - 0
     - [31:0] scrub sequences finished on subchannel s
   * - 0x0640 + 4s
     - ``SCRUB_WRITTEN[s]``
     - RO, scrubber
     - 0
     - [31:0] scrub sequences that wrote their line back
   * - 0x0660 + 4s
     - ``SCRUB_ERR[s]``
     - RO, scrubber
     - 0
     - [31:0] scrub write-backs answered with an AXI error
   * - 0x0680 + 4s
     - ``SCRUB_DROP[s]``
     - RO, scrubber
     - 0
     - [31:0] demand records dropped because the demand queue was full
   * - 0x0700
     - ``KEY_TARGET``
     - CFG, encryption
     - 0x00000000
     - [5:0] key ID, [10:8] owner of a load
   * - 0x0704
     - ``KEY_CMD``
     - CFG, encryption
     - 0x00000000
     - [0] operation (0 load, 1 erase), [31] go
   * - 0x0708
     - ``KEY_STATUS``
     - RO, encryption
     - 0x00000000
     - [0] busy, [1] done, [2] error, [6:4] reason of the last key command
   * - 0x0710 + 4i
     - ``KEY_K1_i``
     - WO, encryption
     - 0x00000000
     - [31:0] key bytes 4i to 4i+3 of K1, byte 4i in [7:0]. Reads as zero.
   * - 0x0720 + 4i
     - ``KEY_K2_i``
     - WO, encryption
     - 0x00000000
     - [31:0] key bytes 4i to 4i+3 of K2, byte 4i in [7:0]. Reads as zero.
   * - 0x0800 + 4k
     - ``KEY_INFO[k]``
     - RO, encryption
     - 0x00000000
     - [0] valid, [10:8] owner, [29:16] extents holding key ID k, releasing
       extents included
   * - 0x1000 + 0x100h + 0x10w
     - ``WIN_BASE[h][w]``
     - CFG
     - window 0: 0x80000000
     - [17:0] base in 256 MB units, [31] valid
   * - 0x1004 + 0x100h + 0x10w
     - ``WIN_SIZE[h][w]``
     - CFG
     - window 0: 0x00000400
     - [17:0] size in 256 MB units
   * - 0x1008 + 0x100h + 0x10w
     - ``WIN_CTRL[h][w]``
     - CFG
     - window 0: 0x00000013 + (128h << 16)
     - [1:0] log2 of the way count, [4] 4 KB granularity, [10:8] first
       subchannel, [25:16] local extent base
   * - 0x1080 + 0x100h
     - ``HOST_CTRL[h]``
     - CFG
     - 0x00000000
     - [1:0] QoS class, [8] port reset request, [9] drain mode (0 abort)
   * - 0x1084 + 0x100h
     - ``HOST_STATUS[h]``
     - RO
     - 0x00000000
     - [0] fatal, [1] port reset active, [2] port reset done
   * - 0x2000 + 8d
     - ``DEV_CORR[d]``
     - RO
     - 0x00000000
     - [15:0] symbols corrected on device d
   * - 0x2004 + 8d
     - ``DEV_UNCORR[d]``
     - RO
     - 0x00000000
     - [15:0] uncorrectable lines touching device d, [31:16] leaky bucket
   * - 0x3000 + 8i
     - ``POISON_LINE[i]``
     - RO
     - 0x00000000
     - [31:0] line address of poison-list entry i
   * - 0x3004 + 8i
     - ``POISON_INFO[i]``
     - RO
     - 0x00000000
     - [2:0] subchannel, [31] valid

Windows 1 to 7 of every host reset to zero. The window fields have the
meaning given under Address map and extents. ``HOST_CTRL`` bit 8 is the
register request for a port reset described under Port reset.

A register refuses no value of a field, and the values of a CFG field that
have no normal meaning act as follows:

* ``EXT_CMD`` operation 3 is refused when the command runs (see Extent
  commands).
* An ``INJ_CTRL`` device from 10 to 15 matches no write (see Error
  injection).
* A ``WIN_CTRL`` first subchannel that is not a multiple of the way count
  can make two ways of the window share a subchannel (see Address map and
  extents).

Every value of a count, cap or period, 0 included, follows the rule given
with its setting.

Each subchannel scheduler shares its command slot among the hosts whose
queue head can issue by weighted round robin. The host that wins keeps the
grant for up to the weight of its QoS class (``CLASS_WEIGHT``) commands in a
row, where a weight of 0 counts as 1, and the grant then passes to the next
such host in index order. ``CTX_CAP`` limits the read and write contexts one
host may hold on one subchannel. A host at its cap issues no further command
of that kind there until one of its contexts frees, a partial write needing
both kinds. A cap of 0 keeps the host from issuing that kind at all, and a
cap above the contexts left for host traffic (``RdCtx`` - ``RdCtxRsv`` and
``WrCtx`` - ``WrCtxRsv``) acts as that number. Besides its cap, a host shares the
contexts of a subchannel with the other hosts. With L contexts of a kind left
for host traffic and N hosts (``NumHosts``), every host can always take
(L + N) / (2N) of them, rounded down. That is 8 read and 4 write contexts in
the shipped builds and 30 and 14 in the two-host layout build. It takes more
only while it is open (see Host port, Credits) and while more are free than
the other hosts can still take to reach their own number. A read context stays
busy until its response leaves, and a host takes one beyond its own number
only while it holds fewer than half of those left for host traffic, rounded
up (60 in the shipped builds). A write context stays busy until the write's
B, and a host takes one, within its own number or beyond, only while it has
fewer than half of the write contexts left for host traffic, rounded up (28
in the shipped builds), writes on the subchannel that are issued and not yet
answered. No host therefore holds more than that half of either kind, whatever
its cap. A closed host takes no context beyond its own number, however many
such hosts there are.

``CORR_LINES`` and ``UNCORR_LINES`` count the corrector's records of host,
merge, patrol and sparing reads. Records of demand scrubs and of AXI read
errors are counted in neither. Both counters saturate at 0xFFFFFFFF and clear only at ``rst_ni``,
and so do the ``SCRUB_*`` counters. The other 16-bit counts saturate as well.

Error injection
~~~~~~~~~~~~~~~

While the active ``INJ_CTRL`` enable is set, subchannel ``INJ_CTRL[6:4]``
XORs the 64-bit pattern into the eight stored bytes of device
``INJ_CTRL[15:12]`` of every line it writes to rank ``INJ_CTRL[9:8]``
(``line[31:30]``). Pattern byte ``k`` (bits ``8k+7`` to ``8k``) goes into
codeword byte ``8 * device + k``, which is WDATA for devices 0 to 7 and WUSER
for devices 8 and 9. The pattern is applied after the check bytes and the
spare placement are formed, so the device named is the physical device. Host
writes, partial-write merges and scrub and sparing write-backs are all
matched. The write completes normally, and later reads of the line see the
error. A device number from 10 to 15 matches no write. With once set, only
the first matching write after the commit is changed.

A write is matched in the cycle it is encoded, which comes after the
scheduler has issued it and before its AW and W are offered at the port. A
commit therefore never changes a write whose AW was offered before the end of
the commit's access phase. A write offered after the commit may have been
encoded before it and may or may not be changed, so compare its W beat with
the encoding of its data to tell. The same holds for a commit that clears the
enable. With once set, the write that is changed is the first in AW order on
that subchannel among those encoded after the commit, and ``INJ_STATUS``
reads 1 from the cycle after it was encoded.

Reset and the register port
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rst_ni`` returns every register to its reset value. An access phase while
``rst_ni`` is low completes with ``PSLVERR`` and has no effect, and so does an
access phase whose setup phase was cut by ``rst_ni``. You start it again with
a new setup phase. The setup phase of the next access may come in the first
cycle after ``rst_ni`` rises.

Scrubbing
~~~~~~~~~

Each subchannel has a patrol pointer that starts at line 0 after
``rst_ni``, steps through all 2^32 lines of the subchannel and wraps. While
``scrub_en`` is set, one patrol read falls due every ``scrub_interval``
cycles (an interval of 0 counts as 1). The count restarts when ``scrub_en``
is set and at ``rst_ni``, so the first read falls due one interval later,
and a shorter interval takes effect at once. A read that falls due while the previous one
still waits for the subchannel is dropped, so patrol reads never pile up.
When you clear ``scrub_en``, a read that has fallen due but has not yet been
passed to the subchannel is dropped. One already passed to it still runs as
usual, so patrol reads can reach the port after the commit that clears the
bit.
``SCRUB_POS`` gives the next patrol line.

The pointer moves only at ``rst_ni`` and by one line for each patrol read,
so neither ``scrub_en``, a change of interval, a commit, a port reset nor a
sparing pass moves it back or restarts it. Patrol reads reach the subchannel
port in pointer order, and each patrol read of a subchannel is of a higher
line than the one before it until the pointer wraps. Demand scrubs and
sparing reads can come between them. Several scrub sequences of one
subchannel can be open at once, each holding the lock of its own line, so
their write-backs reach the port in the order the memory answers the reads,
not in pointer order. To check a patrol write-back, compare its line
with the patrol reads that reached the port before its AR, not before its
write-back.

A correction record of a host read (not of a partial-write merge, scrub or
sparing read) that is corrected, uncorrectable or an AXI read error enters
the demand queue of its subchannel, unless every correction lay on the failed
device's group. The queue holds 8 lines and is served before the patrol. A
record for the line most recently queued, while that line is still queued,
is merged into it. A record that finds the queue full is dropped and counted
in ``SCRUB_DROP``. The demand queue runs whatever ``scrub_en`` says.

A scrub reads the line and writes it back only when the read needed a
correction outside the failed device's group, or rewrites it with the poison
marking when it was uncorrectable or read with an AXI error. A clean or
poisoned line is not written. The poisoned rewrite stores the data bytes as
the read returned them. A line read through a failed device that returns the
same bytes on every read therefore reads with the bare poison marking after
that rewrite, as a poisoned line, and later scrubs of it write nothing. Read
and write-back hold the line lock, so a host write to the same line lands
before or after the whole scrub, never between, and is never overwritten by
the scrub's older data.

A scrub of a line that the sparing engine is re-encoding waits for the line
like a host request. A scrub that finds the line's sparing write-back already
completed but the line still locked ends at once, with no read and no
write-back, and counts in ``SCRUB_DONE`` only. The line has just been written
in the spared layout, so nothing is lost.

A scrub write-back answered with an AXI error is counted in ``SCRUB_ERR``,
raises no event and is not retried, and the contents of its line are then
unspecified.

Sparing
~~~~~~~

When a device is marked failed while ``spare_en`` is set, the sparing engine
re-encodes lines 0 to ``SPARE_LIMIT`` of its rank (subchannel lines
``{r, line}``) in the spared layout while the rank stays online. The limit
names the last line, so all ones is the whole rank. The limit is taken when the rank starts. One
rank is spared at a time, and the next waits in the error manager. While
``spare_en`` is clear no new rank starts, and a rank already running goes
on. ``RANK_STATE`` bit 9 is set while the rank runs.

Each rank keeps a watermark (``SPARE_MARK``) and a window of
``SpareInFlight`` bits (``RANK_STATE[23:16]`` in both shipped builds). Bit
``i`` of the window stands for the one line ``L`` with ``W <= L < W +
SpareInFlight`` and ``L mod SpareInFlight = i``, where ``W`` is the
watermark. The window never shifts. A line of a rank with a failed device is
read and written in the spared layout when the rank is spared (bit 8), when
``L < W``, or when ``L`` lies in the window and its bit is set. Every other
line uses the degraded layout. Host reads and writes, partial-write merges
and scrubs all follow this rule, which the scheduler applies when it issues
the command.

Up to ``SpareInFlight`` lines are re-encoded at a time, each under its line
lock from its read until its write-back completes. A write-back answered with
OKAY sets the line's window bit, and the line is then called published. The
bit is visible to the scheduler at least one cycle before the lock is
released, so a request that waited for the line sees its new layout. The
lock and the write context are released two cycles after the bit is set,
without waiting for the watermark. The watermark passes a line only when it
is published and every line below it was passed, and it clears the line's
bit as it passes. A host request to a line in flight waits for its
write-back to complete.

Every line read by the engine is written back. A line that was poisoned,
uncorrectable or answered with an AXI read error is written in the spared
layout with the poison marking, so it reads as poisoned afterwards.

A write-back answered with an AXI error raises ``HF_EV_SPARE_ERR`` with the
line, and the line is re-encoded again. The line is taken to be stored as it
was before the failed write, so its bit stays clear and it still reads in the
degraded layout. An error storm can lose ``HF_EV_SPARE_ERR`` events, which
are then counted in the overflow record.

When the watermark passes the limit, ``HF_EV_SPARE_DONE`` is raised with the
watermark in ``info``. With a limit of all ones ``RANK_STATE`` bit 8 (spared)
is set and ``SPARE_MARK`` reads 0x3FFFFFFF. With a smaller limit the
watermark stays at the limit plus one with bit 8 clear, and the lines above
the limit keep the degraded layout unless their window bits are set. A rank
that is started again goes on from its watermark. All sparing state,
watermarks and window bits included, is cleared by ``rst_ni`` together with
the failed-device table. The watermark and the window bits of a rank do not
change while bit 9 is clear.

Each line may be retried ``SPARE_RETRY`` times, so its write-back fails at
most ``SPARE_RETRY`` + 1 times. The retry count is taken when the rank
starts. When a line's last allowed write-back fails, the pass stops:

* No new line and no further retry is issued. A request that the engine
  already presented to the subchannel is still taken.
* The engine waits until every issued line has completed. A late OKAY
  publishes its line, and a late error leaves its line degraded. The
  watermark goes on over published lines at its bottom as usual.
* Then every lock of the pass is released, ``RANK_STATE`` bit 10 is set and
  bit 9 cleared, and ``HF_EV_SPARE_STOP`` is raised with the given-up line
  (the rank line, without the rank bits) in ``info``.

Nothing is written back, so no line is ever left in a layout other than the
one it is read in. The rank stays online in a mixed layout: spared below the
watermark, spared for the published window lines and degraded otherwise.
Host requests to the rank are served throughout, and a request that waits
for a line of the pass waits at most for the completions and retries of the
lines in flight. After the stop event the engine takes the next rank.

You restart stopped ranks by writing ``SPARE_CTRL`` with bits 0 and 31 set
and then 1 to ``COMMIT``. Every rank stopped at that moment is restarted, one
at a time and ahead of ranks that the error manager has queued, whenever
``spare_en`` is set and the engine is idle. A restarted rank clears bit 10,
goes on from its watermark and takes ``SPARE_LIMIT`` and ``SPARE_RETRY`` as
they are when it starts. A restart of a rank whose fault is still present
stops again at the same line. A restart with no rank stopped does nothing.

A restarted rank resumes at its watermark. Its published window lines count
as completed and are not read again. The other window lines are re-encoded,
and then the lines after the window. If you lower ``SPARE_LIMIT`` below
published window lines before the restart, those lines stay published and
are read spared by their bits. When the watermark then stops at the limit
plus one, their bits stay set and do not change.

Without the sparing engine a failed rank stays in the degraded layout,
``RANK_STATE`` bits 9 and 10 read zero, and ``SPARE_MARK``, ``SPARE_LIMIT``,
``SPARE_RETRY`` and ``SPARE_CTRL`` answer with ``PSLVERR``. Without the
scrubber the ``SCRUB_*`` registers answer with ``PSLVERR`` and no line is
scrubbed.

Interrupt port
--------------

The MSI port carries one message per valid and ready handshake.

================= === ===== ======================================
Signal            Dir Width Meaning
================= === ===== ======================================
``msi_valid_o``   out 1     A message is offered
``msi_data_o``    out 32    Message data
``msi_ready_i``   in  1     The message is taken
================= === ===== ======================================

``msi_data_o`` is ``msi_data`` as it was in the cycle the message was raised, and ``msi_valid_o`` and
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
