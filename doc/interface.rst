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
cycles. Only then do the host ports begin to grant request credits. A host
port reset is not a reset of flops and is described with the host port.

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

A protocol error puts the port into the fatal state. The port raises
``host_fatal_o``, stops granting credits, discards further requests and
sends no more responses until a port reset. The other ports keep running.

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

A port reset is requested by ``host_port_rst_i`` or by the port's reset
register. The request is latched. While it is active the port accepts no
request and sends no response, and its outstanding transactions are retired:
queued descriptors are removed, transactions already at AXI complete and
their data and completions are discarded. ``host_port_rst_done_o`` rises
when the last old entry is freed. The port leaves the reset state and grants
fresh credits only when ``host_port_rst_i`` is low, the register request is
clear and the old entries are freed. The tags restart free with new
generations, so no old response can match a new request.

Port reset is specified here but not built yet. Until it is,
``host_port_rst_i`` is ignored and ``host_port_rst_done_o`` stays low.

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
Release (2)        owned or shared            Every permission is revoked at once,
                                              then the extent drains and is freed
================== ========================== =====================================

A command that the extent's state does not allow, or that names a subchannel
the build does not have, changes nothing. It ends with ``done`` and ``error``
set and logs an ``HF_EV_EXT_ERR`` event. A command committed while another
command is still busy is refused. It sets ``error``, leaves ``busy`` and the
running command alone, and logs an ``HF_EV_EXT_ERR`` event. Poll ``busy``
before you commit the next command.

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
every host. An add, share or release of it is refused from then on, because
a late access of the old holder could still reach memory. Only a reset of
the block frees it.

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
``{op, 3'b000, extent}`` in ``info[17:0]``. The hosts field names the released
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
A request meets the release of its extent Served if it took its tracker entry
                                          before the revoke, otherwise
                                          ``HF_ST_PERM_ERR`` with no effect
Write with ``poison`` set                 Later reads return ``poison``
Partial write to a poisoned or            The line stays poisoned
uncorrectable line
Full write to a poisoned line             Later reads return the new data
Read of a line with a correctable error   Not built yet, see below
Read of an uncorrectable line             ``HF_ST_OK`` with ``poison``
AXI read error response                   ``HF_ST_OK`` with ``poison``
AXI write error response                  ``HF_ST_MEM_ERR``, line contents
                                          unspecified
========================================= ===================================

Until the corrector is built, every line whose remainder is neither zero nor
the poison marking is returned poisoned, so single-device errors are
reported as poison rather than corrected.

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

The block keeps ``axi_b_ready_o`` and ``axi_r_ready_o`` high. It may have up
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
message per valid and ready handshake. The error manager that drives it is
not built yet, and ``msi_valid_o`` stays low.
