Synthesis and layout
====================

The block is built for ASAP7 at 425 MHz (a 2,353 ps period). Two make targets
run outside CI. ``make synth`` maps every unit at full size to ASAP7 cells and
times it at the slow corner. ``make pnr`` lays out a reduced build with two
hosts and two subchannels through the OpenROAD flow, unit by unit. Both need
Yosys with ``read_slang``, OpenSTA (``sta``), OpenROAD and the OpenROAD flow
scripts, with ``FLOW_HOME`` pointing at the flow folder that holds
``platforms/asap7``.

Unit synthesis
--------------

Run it from the repository root::

    make synth

The units are listed in ``syn/units.txt``, one line each, with the module
name, the number of instances that the full-size sum takes of it (0 for a unit
that a slice already contains) and its mapping. To add a unit, for example the
corrector inside ``hf_subch``, you add one line::

    hf_corrector    0  flat

Each unit is elaborated from ``rtl/hf_pmc.f`` with ``SYNTHESIS`` defined and
its assertions left out, flattened and mapped by ABC against the WC corner
Liberty files (RVT, SS, 0.63 V, 100 C) with a 2,353 ps delay target. The RAM
macros behind ``hf_ram_1p`` and ``hf_ram_1r1w`` are black boxes taken from the
platform's Liberty views, so their area counts and their pins are timed. The
units run in parallel (``SYNTH_JOBS``, 8 by default, so limit it on a shared
machine), and each run is stopped after ``SYNTH_TIMEOUT`` seconds (2,700 by
default). A unit marked ``hier`` keeps its submodules and is mapped one module
at a time, as the layout flow maps with ``SYNTH_HIERARCHICAL``. ``hf_tracker``
is mapped this way because its flat netlist (about 306,000 generic cells) did
not finish in ABC within ``SYNTH_TIMEOUT``, so constants from the tracker do
not reach its write buffer, release snapshot, find-first-set and arbiters.

Every unit is then timed twice against an ideal 2,353 ps clock with input and
output delays of 20% of the period:

* OpenSTA on the netlist as synthesis wrote it (``raw slack``). Synthesis
  leaves nets unbuffered, so a stall or valid signal that drives a thousand
  flops shows several nanoseconds on this path.
* OpenROAD after ``repair_design`` has buffered the high fanout nets, still
  without placement or wire load (``slack``). This is the figure to judge a
  pipeline stage by.

The asynchronous reset is left out of both checks because it is unbuffered
until placement. Results go to ``build/synth``:

============================== ===============================================================================
File                           Contents
============================== ===============================================================================
``report.txt``                 Cells, macros, area and slack of every unit, the full-size top and the memories
                               over 4,096 bits
``UNIT/stat.txt``              Cell count by type and area
``UNIT/netlist.v``             Mapped netlist
``UNIT/sta_path.txt``          Worst unbuffered setup path
``UNIT/sta_buffered_path.txt`` Worst setup path after buffering
``UNIT/memories.txt``          Inferred memories over 4,096 bits, which the layout flow refuses
``UNIT/synth.log``             Yosys log
============================== ===============================================================================

A unit that is missing, does not elaborate, runs out of time or cannot be
timed is listed as FAILED and the target exits with an error. A failed unit is
run again on the next ``make synth``, and a unit that passed is run again once
a source or script changes.

The full-size top is not synthesized in one piece. Its size is the sum of the
units with a non-zero count in ``syn/units.txt``, which leaves out the glue in
``hf_pmc_top``. Note that wherever ``hf_pmc_top`` drives a run-time setting
from a constant, synthesis of a top folds away logic that the units keep on
their own.

================= ========= ==================================================================================
Unit              Instances Contains
================= ========= ==================================================================================
``hf_host``       8         ``hf_host_port`` (with ``hf_ingress_fifo``, ``hf_host_contain`` and
                            ``hf_host_tags``), ``hf_addr_decode``, ``hf_firewall``
``hf_subch``      8         ``hf_sched`` (with ``hf_ecc_enc``), ``hf_rdbuf`` (with ``hf_ecc_check`` and
                            ``hf_corrector``), ``hf_rmw``
``hf_bg_arb``     8
``hf_tracker``    1         ``hf_trk_wbuf``, ``hf_trk_snap``
``hf_pool_map``   1         ``hf_ext_mgr``
``hf_rsp_switch`` 1
``hf_scrubber``   1
``hf_sparing``    1
``hf_err_mgr``    1         ``hf_err_count``, ``hf_err_poison``, ``hf_err_evq``
``hf_regs``       1
================= ========= ==================================================================================

The ``hf_host`` slice is synthesized once, with its slice number as an input,
and stands for all eight.

Unit results
~~~~~~~~~~~~

Every figure in this table is from one ``make synth`` run of the release
RTL (31 minutes with ``SYNTH_JOBS=2``), except the rows of ``hf_rdbuf``,
``hf_sched`` and ``hf_tracker``. The ``hf_rdbuf`` row comes from ``make
build/synth/hf_rdbuf/buffered`` on the RTL with the context share and the
larger ready lists and completion queues. The ``hf_subch`` slice, the
full-size sum and the layout build were not synthesized again.
The rows of ``hf_sched`` and ``hf_tracker`` come from
``make build/synth/hf_sched/buffered`` and ``make build/synth/hf_tracker/buffered``
on the present RTL, with write contexts freed at B and tracker entries freed
at the completion of the memory access. The rows of ``hf_host``, ``hf_rdbuf``,
``hf_subch`` and the sums that hold them are of the RTL before those changes
and before the open gate of the firewall's tracker takes. The changed return
buffer and host units were timed in their layout tops only
(``hf_pnr_rdbuf_wrec``, ``hf_pnr_rdbuf_release``, ``hf_pnr_firewall`` and
``hf_pnr_host_contain``, see Layout results). Cells include the RAM macros, the
area is the Liberty area of cells and macros before placement, and slack is
the WC setup slack after buffering. The last row is the two-host,
two-subchannel build that the gate-level checks run, synthesized whole with
its hierarchy kept. Every unit meets the 2,353 ps clock after buffering.

===================================== ======= ====== =========== =======================================
Unit                                  Cells   Macros Area (um^2) Slack (ps)
===================================== ======= ====== =========== =======================================
``hf_ecc_enc``                        18,239  0      3,195       +1,350
``hf_ecc_check``                      18,328  0      3,167       +1,074
``hf_corrector``                      67,387  9      11,704      +1,142
``hf_rdbuf`` (with ``hf_corrector``)  156,360 23     29,787      +1,072
``hf_rmw``                            12,719  0      2,160       +1,241
``hf_sched``                          113,084 0      17,338      +291
``hf_subch`` slice                    269,712 23     47,443      +791
``hf_ingress_fifo``                   229     0      33          +1,533
``hf_host_contain``                   93      0      14          +1,254
``hf_host_tags``                      31,000  0      4,710       +741
``hf_host_port``                      65,119  10     12,432      +930
``hf_addr_decode``                    4,556   0      655         +824
``hf_firewall``                       4,653   4      1,904       +1,060
``hf_host`` slice                     74,606  14     14,962      +716
``hf_tracker`` (hierarchical)         225,672 72     50,877      +787
``hf_rsp_switch``                     42,329  0      5,895       +581
``hf_ext_mgr``                        2,465   14     5,159       +1,339
``hf_pool_map`` (with ``hf_ext_mgr``) 2,679   14     5,185       +1,389
``hf_bg_arb``                         87      0      8           +1,226
``hf_scrubber``                       18,407  0      2,912       +803
``hf_sparing``                        8,528   0      1,312       +986
``hf_err_count``                      5,737   3      1,645       +897
``hf_err_poison``                     560     2      640         +959
``hf_err_evq``                        14,261  0      2,309       +1,294
``hf_err_mgr``                        37,582  5      7,180       +742
``hf_regs``                           35,377  0      5,562       +1,122
``hf_pmc_pnr_top`` (layout build)     773,857 102    145,316     +715
===================================== ======= ====== =========== =======================================

The corrector's worst path is one Berlekamp-Massey step, from the locator
register through the discrepancy and the update back to the register. Its
cells are mostly XOR networks (23,846 XNOR2 and 3,182 XOR2) and 5,588 flops.
The ``hf_host`` slice had missed the clock by 246 ps, on a path from the tag
table's timed-out flags through the lowest-tag pick and a 256-input reduction
that gave the write flag of the picked tag to the port's timeout response
register. The area mapping had made the reduction and the pick's prefix a
chain of about 40 AND gates. The port now reads the flag of the timed-out tag
from the table when the response leaves, indexed by the staged tag's
register, so the pick feeds only that register, and the slice meets the clock
with +679 ps. Since the port registers its request, bind, error and switch
inputs ahead of the table's lookups, the port meets the clock with +930 ps and
the slice with +716 ps, and the slice's worst path runs from the
``timeout_prescale_i`` setting through the tick compare into the tick counter.
The scheduler's worst path is now the context share, from the
delayed free's context number through the host lookup, the host's count and
the sum of the kept contexts to the share flag of a host (+328 ps, was +850
ps elsewhere before the share). Of the other units the
tightest is the response switch (+581 ps, from ``host_open_i`` through the
grant to ``gnt_valid_o``).

The full-size sum is 3,112,817 cells with 387 macros and an area of
about 576,500 um^2, far above the 0.8 million cells of the size budget. It
adds the rows above with the counts of ``syn/units.txt``, the ``hf_host``
slice's from the run of the present RTL. The
subchannel slices make up 2.2 million of it, the host slices 597,000 and the
tracker 213,000. The response switch adds 42,000, and the error manager,
register block, scrubber, sparing engine, pool map and the eight background
arbiters add 102,000 together.

Without buffering, 16 of the 26 units fail, by 510 ps (``hf_sparing``) up to
41 ns (``hf_regs``), on paths through nets with hundreds to thousands of
loads. The two ECC networks, ``hf_ingress_fifo``, ``hf_host_contain``,
``hf_ext_mgr``, ``hf_pool_map``, ``hf_bg_arb``, ``hf_scrubber``,
``hf_err_count`` and ``hf_err_poison`` pass without buffering.

Where the cells go
~~~~~~~~~~~~~~~~~~

``make synth-kinds`` elaborates every part of the full-size sum without
mapping and counts its generic cells by kind, one bit each (a flop bit, a
two-input multiplexer, one bit of a comparator or of an XOR gate). These are
not mapped cells, but they show which kind of logic a slice is made of. The
last column also holds the few cells of no listed kind.

================== ========= ============ ============ ====== =========== ====================================
Part               Bit cells XOR networks Multiplexers Flops  Comparators AND/OR and adders
================== ========= ============ ============ ====== =========== ====================================
``hf_host`` slice  60,091    0            22,171       10,388 12,939      14,593
``hf_subch`` slice 405,679   264,679      81,455       23,186 8,555       27,804
``hf_pool_map``    5,383     0            4,431        378    132         442
``hf_rsp_switch``  41,728    0            35,280       4,480  504         1,464
``hf_tracker``     281,415   0            112,856      21,380 875         146,304
``hf_bg_arb``      49        0            36           2      4           7
``hf_scrubber``    7,232     0            1,592        2,080  528         3,032
``hf_sparing``     4,026     0            2,044        1,260  349         373
``hf_err_mgr``     15,675    0            7,239        1,523  1,130       5,783
``hf_regs``        36,767    0            27,044       8,032  528         1,163
================== ========= ============ ============ ====== =========== ====================================

In the subchannel slice the two constant XOR networks of the RS(80,64) code
(the encoder in ``hf_sched`` and the fast check in ``hf_rdbuf``) map to about
36,600 cells, 13% of the slice, and are set by the code. The corrector adds
67,387 cells. The rest is the line-order check (192 line signatures of 32 bits
in flops, each compared with the arbitration winner every cycle), the eight
host queues, the FIFOs of ``hf_rdbuf`` and the 512-bit merge of ``hf_rmw``.
Note that ASAP7 has no flop with an enable, so every flop of a table that is
written in place also costs a two-input multiplexer.

In the host slice the 256-entry tag table dominates. Its generation and state
bits are read at five or six places per cycle (request, check, bind, error
response, switch response and timeout sweep), each read is a 256-input
multiplexer, and each per-tag update is a tag decoder. The tracker is made of
its steering: each bank's write data is an AND-OR over the eight hosts' take
data (576 bits each), each subchannel's read data is an eight-input
multiplexer over the banks, and the pool keeps five 1,024-bit vectors with
their decoders. The response switch is a crossbar of eight return paths to
eight hosts.

The 3.1 million cells are therefore mostly the correctors (about 540,000
cells for eight subchannels), the ECC networks (about 290,000), flop tables
that are read at a few places per cycle, and the crossbars between hosts,
tracker banks and subchannels. The crossbars and the ECC networks follow from
the architecture. The tables below can shrink.

Proposed reductions
~~~~~~~~~~~~~~~~~~~

A change is marked applied only when it is in the RTL and its unit and
top-level tests pass.

* Write records (``rtl/subch/hf_rdbuf_wrec.sv``), applied for the B path. The
  B path reads the record together with the line of the write context from
  one ``fakeregfile_64x64`` macro (64 x 60 bits, set by ``ForceMacro`` of
  ``hf_ram_1r1w``), addressed by the AXI identifier as B arrives, in place of
  the 64 x 32 line array in flops and the 64-input multiplexer of ``b_rec``. A
  record is written only at issue and B arrives only for a busy context, so a
  read never meets a write of the same context. ``hf_rdbuf`` went from
  157,634 to 145,985 cells, 24,013 to 21,722 flops, 22 to 23 macros and
  29,637 to 28,172 um^2, with its slack unchanged (``make synth`` of
  ``hf_rdbuf`` alone). Latency and throughput are unchanged. Proposed: the
  completion copy (``cpl_rec_o``) stays in flops until ``hf_rdbuf_release``
  gives the granted context one cycle earlier on a new port.
* Return buffer FIFOs (``hf_rdbuf_slots.sv``, ``hf_rdbuf_release.sv``,
  ``hf_rdbuf_wrec.sv``), proposed. The order FIFO (128 x 11 bits), the merge
  FIFO (128 x 7 bits), the background free FIFO (64 x 6 bits) and the
  per-host FIFOs are ``hf_fifo`` instances in flops. A FIFO primitive that
  keeps its body in a macro behind ``hf_ram_1r1w`` and its head in a register,
  with a bypass for a push into an empty FIFO, would keep the latency. The
  order and merge FIFOs (2,300 flops per subchannel) fit one 128-word macro
  each, and the per-host FIFOs are too small for a macro.
* Line-order check (``rtl/subch/hf_sched_ctx.sv``), proposed. Every context
  keeps its full 32-bit line address (6,144 flops and 192 comparators of 32
  bits per subchannel). A 16-bit signature, which the architecture allows
  (false matches stay below 1% at full load), halves them. A false match only
  parks a command until the context frees.
* Tag table (``rtl/host/hf_host_tags.sv``), proposed. ``tag_gen_q`` (256 x 5
  bits) is read at five places per cycle and the busy, pending and bound bits
  at up to six, so they stay in flops, because a RAM read adds a cycle on the
  request and response paths and the unloaded read latency is 19 of its 20
  cycles. ``tag_entry_q`` (256 x 10 bits) is read only at the switch response
  and could move to a ``fakeregfile_64x64`` pair if the switch response is
  looked up one cycle earlier from the switch grant.
* RAM wrapper (``rtl/prim/hf_ram_1r1w.sv``), applied in part. The wrapper
  writes one cycle late and forwards the pending bits to a read of the same
  word, because the macro gives no defined result for a word read and written
  on the same edge. Its pending data and mask now load on every edge, because
  they are used only while the pending valid is set, and a tracker write
  buffer bank dropped from 8,686 to 6,369 cells and ``hf_tracker`` from
  231,103 to 212,533 cells with the address also loading on every edge. The
  address has its enable again, about seven multiplexers per bank, because the
  equivalence proof of mutant M016 needs it (see Mutation testing, Equivalence
  proofs), and the tracker was not measured again after that. Proposed: a
  parameter for whole-word writes, set by ``hf_trk_wbuf``, would remove the
  two mask registers, about 1,150 flops per bank.
* Tracker take steering (``rtl/core/hf_tracker.sv``), proposed. The write
  data of each bank is an AND-OR over all eight hosts, although bank b is
  offered only to host b minus ``rot_q``. A rotation by ``rot_q`` (three
  multiplexer levels per bit) would replace about 70,000 bit cells with about
  14,000. It is not applied, because the tracker's equivalence proof and the
  top-level tests could not be run again in the time given.

Layout
------

The full-size design is far beyond what one layout run can route on these
machines, so ``make pnr`` lays out a reduced build with two hosts and two
subchannels, unit by unit, from one ``config.mk`` and one SDC (``syn/pnr``).
Its configuration ``HF_PNR_CFG`` is defined once, in
``syn/pnr/hf_pnr_pkg.sv``, and both the reduced top ``hf_pmc_pnr_top`` and
every layout top use it. It overrides these fields of the shipped
configuration:

================= ======= ====================================================================================
Field             Shipped Layout
================= ======= ====================================================================================
``NumHosts``      8       2
``NumSubch``      8       2
``RspCreditMax``  32      8
``ErrRspDepth``   4       2
``TrkEntries``    1,024   128
``TrkBanks``      8       2
``TrkReserved``   32      8
``TrkHostMax``    256     64
``HostQDepth``    8       4
``PendingDepth``  4       2
``EventDepth``    64      16
``SpareInFlight`` 8       2
================= ======= ====================================================================================

``IngressDepth`` and ``PoisonDepth`` keep their shipped values, because at 4
and 32 entries the ingress FIFO and the poison list fall under the RAM
wrappers' limit of 4,096 bits and move from their macros into flops. The read
and write context counts stay at 128 and 64 because ``hf_rdbuf`` numbers its
contexts with the full ``HF_RCTX_W`` and ``HF_WCTX_W``, and the 256-entry tag
table is set by ``HF_TAG_W``, which is not a configuration field. The ECC
networks, the corrector and the 512-bit data paths do not depend on any size.

Check the reduced top before a layout run::

    make pnr-check

It runs slang, the Yosys elaboration check of ``make elab`` and Verilator
``-Wall`` on ``hf_pmc_pnr_top``, and slang on every layout top, so that a
wrapper whose unit has changed its ports fails before a run. All of them
pass on the present RTL, with its 32 layout tops.

Layout tops
~~~~~~~~~~~

The flow's own synthesis mapped the whole reduced build to 1,093,363 cells
(``make pnr PNR_TARGET=synth`` on ``hf_pmc_pnr_top``), measured before the
change to ``hf_ram_1r1w`` and with the ingress FIFO and the poison list in
flops, and not run again since. Detailed routing sets the memory of a run.
It took 6.3 GB for ``hf_pnr_rmw`` (15,711 cells) and 10.0 GB for
``hf_pnr_host_stamp`` (28,987 cells), and the host port (94,872 cells) passed
the machine's 24 GB a fifth of the way through its first pass, so the build
is laid out unit by unit. Each unit is its own layout top, a wrapper
in ``syn/pnr/tops`` that instantiates the unit with ``HF_PNR_CFG``, the same
parameters that ``hf_pmc_pnr_top`` gives it and its own ports as the top's
ports. A unit over about 40,000 cells is laid out by its submodules instead,
or, like the host port and the tracker, places its largest submodule as a
hard macro. Two
siblings that pass wide signals between them share one top, connected
exactly as their parent connects them, so those signals are wires inside the
top and only the signals that leave the pair are its ports. The list is
``syn/pnr/tops.txt``, with the core utilization of each top.

======================== ====================================================== ================== ====================
Layout top               Unit                                                   Part of            Cells (estimate)
======================== ====================================================== ================== ====================
``hf_host_tags``         ``hf_host_tags``, the tag table, with no wrapper       ``hf_host_port``   41,708
``hf_pnr_host_port``     ``hf_host_port`` with the tag table as a macro         host slice         49,730
``hf_pnr_ingress_fifo``  ``hf_ingress_fifo`` with the host port's record width  ``hf_host_port``   3,319
``hf_pnr_host_contain``  ``hf_host_contain``                                    ``hf_host_port``   89
``hf_pnr_host_stamp``    ``hf_ram_1r1w`` with the 256 tag stamps, in flops      ``hf_host_port``   12,904
``hf_pnr_addr_decode``   ``hf_addr_decode``                                     host slice         4,556
``hf_pnr_firewall``      ``hf_firewall``                                        host slice         4,650
``hf_pnr_sched_select``  ``hf_sched_queues`` and ``hf_sched_arb``                ``hf_sched``       3,925
``hf_pnr_sched_track``   ``hf_sched_check`` and ``hf_sched_ctx``                 ``hf_sched``       54,685
``hf_pnr_sched_issue``   ``hf_sched_issue`` with ``hf_ecc_enc``                 ``hf_sched``       66,282
``hf_pnr_ecc_enc``       ``hf_ecc_enc``                                         ``hf_sched_issue`` 18,239
``hf_pnr_ecc_check``     ``hf_ecc_check``                                       ``hf_rdbuf``       18,328
``hf_pnr_corr_syn``      ``hf_corr_syn``                                        ``hf_corrector``   4,179
``hf_pnr_corr_bm``       ``hf_corr_bm``, one of the four units                  ``hf_corrector``   7,097
``hf_pnr_corr_omega``    ``hf_corr_omega``                                      ``hf_corrector``   5,204
``hf_pnr_corr_chien``    ``hf_corr_chien``                                      ``hf_corrector``   24,342
``hf_pnr_rdbuf_slots``   ``hf_rdbuf_slots``                                     ``hf_rdbuf``       39,623
``hf_pnr_rdbuf_wrec``    ``hf_rdbuf_wrec``                                      ``hf_rdbuf``       15,036
``hf_pnr_rdbuf_release`` ``hf_rdbuf_release``                                   ``hf_rdbuf``       8,247
``hf_pnr_rmw``           ``hf_rmw``                                             subchannel slice   12,719
``hf_pnr_trk_wbuf``      ``hf_trk_wbuf``, the tracker's write buffer            ``hf_tracker``     15,900
``hf_pnr_tracker``       ``hf_tracker`` with the write buffer as a macro        shared             18,500
``hf_pnr_rsp_switch``    ``hf_rsp_switch``                                      shared             6,571
``hf_pnr_pool_map``      ``hf_pool_map`` with ``hf_ext_mgr``                    shared             2,441
``hf_pnr_err_mgr``       ``hf_err_mgr``                                         shared             35,583
``hf_pnr_scrubber``      ``hf_scrubber``                                        shared             6,048
``hf_pnr_sparing``       ``hf_sparing``                                         shared             3,226
``hf_pnr_regs``          ``hf_regs``                                            shared             35,731
``hf_pnr_bg_arb``        ``hf_bg_arb``, one per subchannel                      shared             85
``hf_pnr_aes_enc``       ``hf_aes_enc`` with metadata as wide as a block        inline encryption  80,433
``hf_pnr_aes_dec``       ``hf_aes_dec`` with metadata as wide as a block        inline encryption  100,661
======================== ====================================================== ================== ====================

The AES pipelines are not in the block yet and are laid out whole, once
each, because the units that will hold them place them as hard macros. Their
metadata is as wide as the XTS tweak that travels beside a block. Their
counts are from the flow's own synthesis of the wrapper, which maps the XOR
networks to about 1.8 (encryption) and 2.1 (decryption) times the cells of
``make synth``, so both are far past the size at which other units are laid
out by their submodules.

The other estimates come from the flow's synthesis of the whole reduced build for
the shared units (the error manager less its poison list in flops), from
``make synth`` at full size for the host slice's units, the ECC networks, the
merge and the background arbiter, from the flow's synthesis of the wrapper
(``make pnr PNR_TARGET=synth``) for ``hf_host_tags``, ``hf_pnr_host_port``
(with the tag table as one macro cell), the scheduler's three tops,
``hf_pnr_rdbuf_slots`` and ``hf_pnr_corr_lines``, and from a generic Yosys
mapping of the wrapper for the other submodules. The generic mapping
synthesizes the macro models into flops, so it overstates ``hf_rdbuf_wrec``.
It understated ``hf_sched_ctx`` (18,471 generic cells), which the flow maps
to 36,160 cells on its own and to 34,704 inside ``hf_pnr_sched_track``. The
flow mapped the whole tracker to 34,421 cells, which the two tracker tops
share as a generic Yosys count of the tracker does (8,212 of 17,825 cells in
the write buffer).

The scheduler is laid out in three tops. ``hf_pnr_sched_select`` holds the
host queues and the arbiter, which takes the queue fronts, and
``hf_pnr_sched_track`` holds the line-order check and the context tables,
whose lines and flags (6,528 bits) the check compares against. Its
issue stage is the third. The corrector is laid out by its syndrome,
Berlekamp-Massey, evaluator, Chien and line store parts, and the return
buffer by its slots, write records and release, beside the fast check and
the corrector, which ``hf_rdbuf`` instantiates next to its slots. No parent
fits one run at these sizes: the scheduler's three tops add up to about
125,000 cells, the corrector is 67,387 and the return buffer with its check
and corrector over 140,000. Abstracts of laid-out children were not used,
so the own logic of these parents lies in no layout top, apart from the few
gates that ``hf_sched`` puts on the pins between paired submodules (the
record enables of the context tables and the arbiter's background issue),
which the pair tops repeat. A generic Yosys count of ``hf_pmc_pnr_top`` with
every listed unit as a black box gives it as follows.

========================= ============== =====================================================
Module                    Generic cells  Contents
========================= ============== =====================================================
``hf_corrector``          3,979 each     unit selection, evaluator hand-off, output stage
``hf_subch``              81 each        glue
``hf_sched``              17 each        glue
``hf_rdbuf``              6 each         glue
``hf_host``               4 each         glue
``hf_pmc_top``            26             glue
========================= ============== =====================================================

That is about 8,200 generic cells in the two-host, two-subchannel build.

The host port places its tag table, ``hf_host_tags``, as a hard macro. The
tag table is laid out first as a top of its own, and because the flow matches
a macro by module name, that top is the module itself with no wrapper. The
module has no parameters, so its layout fits the instance in every build.
After ``finish`` its run writes the abstract with the flow's
``generate_abstract`` step: a LEF view (``hf_host_tags.lef``) and one Liberty
timing model per corner (``hf_host_tags_WC.lib`` and ``hf_host_tags_BC.lib``)
in ``build/pnr/hf_host_tags/results/asap7/hf_host_tags/base``. The seventh
column of ``hf_pnr_host_port`` in ``syn/pnr/tops.txt`` names the macro top,
and ``syn/pnr/config.mk`` then adds the LEF to ``ADDITIONAL_LEFS``, the slow
model to ``ADDITIONAL_LIBS`` (so that synthesis keeps ``hf_host_tags`` as a
black box), each model to its corner's Liberty files and the macro's
``6_final.gds`` to ``ADDITIONAL_GDS``. A macro top has a power ring and M5
pins (the platform's ``BLOCK_grid_strategy.tcl``) and routes no higher than
M5. The top that places it uses ``syn/pnr/pdn_macro_tops.tcl``, the
platform's grid with a macro grid that joins the macro's M5 pins to the M6
straps above it. The two earlier host port runs, with the tag table inline,
ran out of memory in detailed routing (see Layout results) on 94,872 cells.
The flow's synthesis gives 41,708 cells for the tag table and 49,730 for the
rest of the port. The tag table's layout passes and the host port's misses
(see Layout results).

The tracker places its write buffer, ``hf_trk_wbuf``, as a hard macro in the
same way. The write buffer holds the tracker's 18 RAM macros and their hold
buffers, and the pool, the reservations and the release snapshot stay in
``hf_pnr_tracker``. Because the write buffer takes the build's configuration
as a parameter, its top is a wrapper, ``hf_pnr_trk_wbuf``, that fixes
``HF_PNR_CFG``, and the macro takes the wrapper's name. In the synthesis of
``hf_pnr_tracker``, ``hf_trk_wbuf`` is kept as a black box
(``SYNTH_BLACKBOXES``), and ``syn/pnr/synth_macro_tops.tcl`` removes the
parameters of its instance and retypes it to ``hf_pnr_trk_wbuf``. A port
whose width differs from the macro's stops synthesis, so an instance built
with another configuration never takes the macro. Unlike the tag table's
lookups, every path into the write buffer ends at a register, apart from the
read grant that its arbiter forms from the request in the same cycle.

A macro top is powered by ``syn/pnr/pdn_macro_top.tcl``, the platform's
block grid with a macro grid that joins the M4 pins of its RAM macros to the
M5 straps above them. The block grid alone leaves those pins unconnected.
For the tag table, which has no RAM macro, both give the same grid, so its
result stands.

A top with many ports and little logic gets a low utilization, because its die
must be wide enough for every port on its edge. On M4 and M5 the pin placer
puts about 9.7 pins on each micron of the edge. A top marked ``dense`` in the
list also places pins on M6 and M7, about 18 to the micron, because a die
sized for M4 and M5 alone grows to hundreds of microns and is slow and large
to route. For example ``hf_pnr_sched_select`` has 4,054 port bits, 3,724 of
them the run-time settings ``rt_cfg_i`` that the arbiter reads a few fields
of, and 536 um^2 of cells. At 12% its core is 67 um wide, and the pin placer
finds 4,896 places on M4 to M7 around it, where M4 and M5 alone would give
about 2,700. ``hf_pnr_sched_track`` has 4,207 port bits and 7,523 um^2 of
cells, so at 30% its 158 um core takes them on M4 and M5 alone.

The clock pin of a dense top is fixed at the middle of its bottom edge, and
the pin placer puts no other pin within 5 um of it on either side
(``syn/pnr/pins_clock.tcl``). Among the configuration pins, the clock route
of ``hf_pnr_err_mgr`` broke M4 spacing to the pins beside it. The pin placer
may move the clock pin up to 0.1 um off the middle onto a track
(``PNR_CLOCK_SNAP``), so the stretch kept clear is 0.1 um wider on each side.
After pin placement ``syn/pnr/pins_clock_check.tcl`` stops the run if the
clock pin lies elsewhere or another pin lies within the 5 um. Every dense
top in Layout results passed this check, its nearest pin 5.004 to 5.136 um
from ``clk_i``.

Running the layout
~~~~~~~~~~~~~~~~~~

You run every listed top, in list order, with ``make pnr``, and one top, for
example the scheduler's queues and arbiter, with::

    make pnr PNR_TOP=hf_pnr_sched_select

``PNR_TOPS`` takes a list of tops, ``PNR_TARGET`` the flow step to stop at
(``finish`` by default, for example ``synth`` or ``grt``) and ``PNR_CORES``
the cores of each run (2 by default). Each top runs in its own folder,
``build/pnr/TOP``, with the flow's output in ``flow.log`` and the flow's
``logs``, ``reports`` and ``results`` folders. A failing top is reported, the
next one is started, and the target fails at the end. A layout takes about an
hour per 30,000 cells, and longer on a loaded machine. Start it in the
background on a clean copy of the repository and keep other builds small
meanwhile. To run two tops at a time you start two ``make pnr``, each with its
own ``PNR_TOPS``.

The host port needs the abstract of its tag table, and the tracker that of
its write buffer, so you run them in this order::

    make pnr PNR_TOP=hf_host_tags
    make pnr PNR_TOP=hf_pnr_host_port
    make pnr PNR_TOP=hf_pnr_trk_wbuf
    make pnr PNR_TOP=hf_pnr_tracker

A macro top runs to ``finish`` and then ``generate_abstract``. A top that
places it stops at once with a message naming the missing files if the
abstract is not there. A run of a macro top to an earlier step writes no
abstract.

================= ============================================================================================
Setting           Value
================= ============================================================================================
Clock             ``clk_i``, 2,353 ps
Input delay       470.6 ps max, 30 ps min, on every input but the clock, from the clock at the unit's
                  first flop
Output delay      470.6 ps max, -20 ps min, on every output, from the clock at the unit's first flop
Corners           WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C)
Synthesis         slang front end, ``-noabc`` for Yosys's own ``synth``, then the flow's ABC mapping with its
                  area script, hierarchical, no full-adder map
Macros            fakeram7 and fakeregfile LEF and Liberty views from the platform, and the abstract of a
                  macro top from its own run
Macro halo        2 um by 2 um, or the halo of the top's row in ``syn/pnr/tops.txt`` (10 um for the host
                  port and the write buffer) as the spacing between macros, with a 2 um placement
                  blockage around each
Utilization       per top, from ``syn/pnr/tops.txt``
Placement density 0.55, or the density of the top's row (0.40 for the host port and the write buffer)
Clock pin         in a dense top, at the middle of the bottom edge with no other pin within 5 um
Hold margin       20 ps, in the repairs after clock tree synthesis and global routing
Buffer budget     the resizer may add buffers up to the top's own cell count (``syn/pnr/hold_repair.tcl``)
Power grid        the platform's grid, or a top's own grid for a macro top and the tops that place one, with
                  the M1-M2 rail vias at the minimum cut pitch unless ``PNR_RAIL_VIA_PITCH`` is set
                  (``syn/pnr/pdn_rails.tcl``, set to 0.216 um for ``hf_pnr_rdbuf_slots`` alone)
Global routing    the platform's 25% derating of every layer, and in a top that places a macro top 10% on M6,
                  the only horizontal layer over the macro (``syn/pnr/grt_macro_tops.tcl``)
Macro top         placed unturned in the top left corner of the top that places it, 10 um from the core
                  edges, with that top's pins kept off the die edges beside it
                  (``syn/pnr/place_macro_tops.tcl``, ``syn/pnr/pins_macro_tops.tcl``), routed up to M5
                  and powered by a ring, M5 pins and M5 straps joined to its RAM macros
================= ============================================================================================

Detailed routing needs about 0.3 GB per thousand cells, more on a sparse die,
because the router works through the die in four batches of tiles about 8 um
square and keeps the checker's copy of every shape of a finished tile until
its batch ends, so it holds a quarter of the die at once. Most of those shapes
are the V1 cuts between the M1 and M2 rails, which the platform's grid puts
every 36 nm along each row. With ``PNR_RAIL_VIA_PITCH=0.216`` the cuts are
0.216 um apart, and on two tops run with and without it the peak of detailed
routing fell with the same routes, 0 DRC and the same setup and hold slacks:

===================== ===== ============= ============= ==================
Top                   Cells Peak, default Peak, 0.216um Worst IR drop, VDD
===================== ===== ============= ============= ==================
``hf_pnr_corr_syn``   6,362 2,948 MB      2,259 MB      13.7 to 15.3 mV
``hf_pnr_sparing``    4,182 3,429 MB      2,200 MB      0.85 to 1.06 mV
===================== ===== ============= ============= ==================

Both ran on two threads, and one thread saved only about 10%. Only
``hf_pnr_rdbuf_slots``, whose routing ran out of memory at 24.3 GB without
it, uses it among the listed results (16.3 GB with it), and the tops that
miss for memory have not been tried with it.

Every port of a layout top faces another unit on the same clock, so the input
and output budgets of ``syn/pnr/constraint.sdc`` stand for the neighbouring
unit. The maximum of 20% of the period covers the driving flop's
clock-to-output and the wire on the input side, and the wire and the receiving
flop's setup on the output side, so a path between a port and a flop keeps 80%
of the period and a path straight through a unit 60%.

The minimum budgets check hold against the earliest arrival a neighbour can
make. A neighbour that drives its port straight from a flop changes it one
clock-to-output after the edge, and the shortest of the platform's flops at
the fast corner is 32.2 ps (``DFFHQNx1`` at 5 ps of clock slew and 0.72 fF),
so inputs may change 30 ps after the edge. The receiving unit's own path in
front of its flop is in its own netlist and is not counted again. An output
must hold until the receiving flop's hold time has passed, at most 17.1 ps at
the fast corner for clock and data slews up to 40 ps, so the minimum output
delay is -20 ps. A unit-to-unit path is therefore checked twice, once in each
unit, each time with the other unit at its fastest.

The delays are measured from the clock as it arrives at one flop of the unit
(``-reference_pin``, the first flop clock pin by name), not from the ideal
clock edge. In the assembled block the neighbouring unit's flops hang on the
same clock tree, so they see about the same insertion delay as the unit's own
flops. Measured from the ideal edge, every input would arrive one insertion
delay (about 60 ps at BC and 120 to 250 ps at WC) too early at a propagated
flop, and the output budgets would lose the same amount of setup time. Before
clock tree synthesis the clock is ideal and the reference adds nothing. The
SDC has no timing exception.

The fakeram7 and fakeregfile macros have one Liberty view, which is used at
both corners (OpenSTA warns when the BC corner names it again). It asks 50 ps
of hold on every write-data and write-mask pin at BC as at WC, while the RAM
wrapper's write register reaches the pin in about 20 ps at BC, so each such
pin needs two to four hold buffers. With the resizer's default budget of 20%
of the cell count, clock tree synthesis of the write buffer
(``hf_pnr_tracker``, 2,016 failing pins) and of the corrector's line store
(``hf_pnr_corr_lines``, 1,155) stopped with RSZ-0060 after some 7,000 and
1,500 buffers. ``syn/pnr/hold_repair.tcl`` raises the budget to the top's own
cell count in both hold repairs. Their GDS is
empty, which ``GDS_ALLOW_EMPTY`` accepts. The flow's ABC speed script repeats
its mapping five times, and with it one host port alone took about an hour,
so the layout maps with the area script (``ABC_AREA``) and the flow repairs
timing after placement.

After the flow's final report, ``syn/pnr_signoff.tcl`` writes
``hf_signoff.rpt`` in the top's reports folder: the number of logic cells
(taps and fill left out) and macros, their area, the core utilization, the
number of signal nets with two or more pins and no wire, and the worst setup
and hold slack at each corner over every path group (the clock and the
asynchronous reset), timed with the SPEF that the flow extracts from the
routed design. You print one table of every listed top with::

    make pnr-report

It reads ``hf_signoff.rpt`` and the router's ``5_route_drc.rpt`` of each top.
A top passes with no DRC violation, no unrouted net and no negative slack. A
top that has not run, a missing report or a line that cannot be parsed is
listed as such and fails the target.

Layout results
~~~~~~~~~~~~~~

Every top in the table below ran with the present SDC (30 ps minimum input
and -20 ps minimum output delay, see Layout), ``config.mk`` and RTL.
``make pnr-report`` printed it. The cells include the buffers that the flow
adds to repair setup and hold. Every listed top passes setup and hold at both
corners with no DRC violation and no unrouted net. Hold is repaired to a
20 ps margin, and routing leaves a few tops below it (the least +5.9 ps at BC,
``hf_pnr_err_mgr``).

======================== ====== ====== ======== ===== ======== ======= ======== ======= === ======== ======
Top                      Cells  Macros Area     Util. Setup WC Hold WC Setup BC Hold BC DRC Unrouted Result
                                       (um^2)   (%)   (ps)     (ps)    (ps)     (ps)
======================== ====== ====== ======== ===== ======== ======= ======== ======= === ======== ======
``hf_host_tags``         40,793 0      5,722.4  25.3  +173.5   +34.7   +812.7   +39.4   0   0        pass
``hf_pnr_ingress_fifo``  20,191 10     5,229.6  32.4  +710.5   +18.4   +1314.8  +19.1   0   0        pass
``hf_pnr_host_contain``  105    0      13.9     35.0  +1227.9  +23.9   +1326.2  +27.2   0   0        pass
``hf_pnr_host_stamp``    28,987 0      4,040.8  30.4  +766.7   +101.8  +1317.4  +49.0   0   0        pass
``hf_pnr_addr_decode``   9,198  0      1,046.8  33.4  +481.7   +44.7   +1252.3  +32.3   0   0        pass
``hf_pnr_firewall``      7,370  4      2,178.1  31.5  +848.3   +21.0   +1211.1  +1.8    0   0        pass
``hf_pnr_sched_select``  3,926  0      554.1    12.4  +847.9   +42.0   +1159.0  +31.4   0   0        pass
``hf_pnr_sched_track``   54,868 0      7,859.6  30.9  +101.6   +34.2   +752.2   +28.2   0   0        pass
``hf_pnr_sched_issue``   66,985 0      9,365.9  35.9  +558.5   +36.4   +1142.4  +23.2   0   0        pass
``hf_pnr_ecc_enc``       38,411 0      4,971.8  36.5  +1022.3  +21.3   +1470.9  +25.4   0   0        pass
``hf_pnr_ecc_check``     45,091 0      5,620.3  36.5  +360.6   +35.4   +1171.2  +23.5   0   0        pass
``hf_pnr_corr_syn``      6,362  0      917.6    36.0  +710.6   +36.2   +1339.3  +29.4   0   0        pass
``hf_pnr_corr_bm``       8,671  0      1,123.7  34.9  +857.8   +39.1   +1364.1  +30.1   0   0        pass
``hf_pnr_corr_omega``    7,128  0      884.1    36.1  +843.2   +48.1   +1350.7  +36.0   0   0        pass
``hf_pnr_corr_chien``    26,036 0      3,409.5  35.2  +984.0   +40.1   +1311.3  +29.5   0   0        pass
``hf_pnr_corr_lines``    14,506 10     4,228.6  34.8  +1018.3  +20.3   +1407.7  +23.5   0   0        pass
``hf_pnr_rdbuf_slots``   48,581 12     10,136.8 21.9  +424.2   +38.2   +949.8   +22.9   0   0        pass
``hf_pnr_rdbuf_wrec``    2,141  1      543.5    32.7  +1230.8  +24.9   +1331.1  +9.4    0   0        pass
``hf_pnr_rdbuf_release`` 24,788 0      3,619.5  31.8  +886.0   +35.4   +1332.3  +32.3   0   0        pass
``hf_pnr_rmw``           15,850 0      2,619.1  37.6  +966.9   +42.1   +1298.2  +25.3   0   0        pass
``hf_pnr_rsp_switch``    8,492  0      1,156.6  34.5  +972.4   +42.9   +1290.1  +33.3   0   0        pass
``hf_pnr_pool_map``      3,603  8      3,189.4  25.6  +1023.0  +19.7   +1467.2  +22.5   0   0        pass
``hf_pnr_err_mgr``       35,749 2      5,490.5  30.6  +448.4   +29.5   +1217.5  +5.9    0   0        pass
``hf_pnr_scrubber``      6,390  0      908.5    14.0  +998.9   +21.5   +1491.1  +22.7   0   0        pass
``hf_pnr_sparing``       4,183  0      555.9    9.7   +854.6   +37.0   +1323.4  +27.0   0   0        pass
``hf_pnr_regs``          49,585 0      6,680.7  32.6  +583.5   +20.4   +1096.4  +26.2   0   0        pass
``hf_pnr_bg_arb``        247    0      21.2     6.4   +1000.1  +40.3   +1232.7  +32.5   0   0        pass
======================== ====== ====== ======== ===== ======== ======= ======== ======= === ======== ======

``hf_pnr_sched_track``, ``hf_pnr_rdbuf_wrec``, ``hf_pnr_rdbuf_release``,
``hf_pnr_firewall`` and ``hf_pnr_host_contain`` ran again after write
contexts were freed at B and tracker entries at the completion of the memory
access, each once, on a copy of the tree with the present RTL of these tops.
``make pnr-report`` in that copy, which held only these runs, printed their
rows. ``hf_pnr_rdbuf_wrec`` lost the flop copy of its write records, which the
completions no longer need. ``hf_pnr_firewall`` passes with its BC hold slack
at +1.8 ps, below the 20 ps margin that repair aims at. The two other tops
that this change touched, ``hf_pnr_host_port`` and ``hf_pnr_tracker``, were
not run, because their detailed routing needs more memory than the machine
has (see below).

The worst WC path of ``hf_pnr_sched_track`` (+101.6 ps) runs from the check
stage's descriptor input (``b_desc_i``, with its 20% input budget) through
the allocation decision to a host's count of owed writes (``wr_owed_q``). Its
worst path between flops is the context share, from the registered free of a
read context to the read share flags, at +375.9 ps. ``hf_pnr_rsp_switch`` passes the clock
pin check with its nearest pin 5.088 um from ``clk_i``, because the stretch
kept clear now allows for the 0.1 um by which the pin placer may move the
clock pin onto a track. ``hf_pnr_rdbuf_slots`` places the slot store's RAM
macros with a 10 um halo (``syn/pnr/tops.txt``). With the 2 um halo its
global routing ended with 861 overflows in the channels between the macros
and the left edge, which carry most of its input pins and their hold buffers.
Its detailed routing then ran out of the machine's memory at 24.3 GB and 90%
of the first pass, so it is the one top laid out with its rail vias 0.216 um
apart (``PNR_RAIL_VIA_PITCH``, set for it in ``config.mk``).

The tops ran up to global routing two or three at a time on two threads
each. ``hf_pnr_host_stamp`` and the four smallest routed tops had their
detailed routing side by side, and the others one at a time. The latest runs
of ``hf_pnr_sched_track`` (six threads, alone in detailed routing after a
first attempt was stopped for memory by a build beside it), and of
``hf_pnr_rdbuf_wrec``, ``hf_pnr_rdbuf_release``, ``hf_pnr_firewall`` and
``hf_pnr_host_contain`` (two threads each, beside a CI run) are those of the
table. Detailed routing of a
large top needs most of the machine's 24 GB (see Layout for why):

======================== ======= ======= ===========
Top                      Threads Minutes Peak memory
======================== ======= ======= ===========
``hf_pnr_host_stamp``    4       30      10.5 GB
``hf_pnr_rsp_switch``    2       17      3.4 GB
``hf_pnr_rdbuf_wrec``    2       5       1.9 GB
``hf_pnr_rmw``           2       37      6.2 GB
``hf_pnr_rdbuf_release`` 2       33      8.6 GB
``hf_pnr_sched_track``   6       32      21.2 GB
``hf_pnr_ecc_enc``       3       31      12.5 GB
``hf_pnr_ecc_check``     6       31      15.6 GB
``hf_host_tags``         6       27      17.2 GB
``hf_pnr_err_mgr``       6       16      13.2 GB
``hf_pnr_regs``          6       25      19.2 GB
``hf_pnr_sched_issue``   6       33      23.0 GB
``hf_pnr_rdbuf_slots``   7       30      16.8 GB
======================== ======= ======= ===========

``hf_pnr_aes_enc`` passed at the earlier budgets and has not run to the end
at the present ones. Its run reached detailed routing and was stopped to
leave the machine to ``hf_pnr_rdbuf_slots``. The AES pipelines are not yet in
the block.

Four tops have no result at the present budgets. Each missed at the earlier
minimum budgets (117.65 ps in and out), in the runs listed below, and none
has run again, because each needs more memory in detailed routing than the
machine has. Their figures are those of the earlier budgets, whose hold
checks do not stand for the present SDC.

==================== ==== ================================= ============================================
Top                  Runs Furthest step                     Best figures
==================== ==== ================================= ============================================
``hf_pnr_host_port`` 4    detailed routing, killed at       34,168 um^2 with macros at 31%, WC setup
                          22.2 GB                           +188.9 ps after global routing, no
                                                            overflow
``hf_pnr_tracker``   3    global routing, killed in         9,621 um^2 of cells at 22%, WC setup
                          detailed routing                  +426.9 ps and no hold violation after
                                                            global routing
``hf_pnr_trk_wbuf``  1    detailed routing, killed at       9,331 um^2 at 15%, WC setup +482.3 ps and
                          23.2 GB                           no hold violation after global routing
``hf_pnr_aes_dec``   1    global routing, detailed routing  104,813 cells, 12,507 um^2 at 36%, WC
                          not started                       setup +38.2 ps and WC hold +26.3 ps after
                                                            global routing, no overflow
==================== ==== ================================= ============================================

* ``hf_pnr_host_port`` places the tag table as a hard macro (the abstract of
  ``hf_host_tags`` above) and the ingress queue's ten RAM macros with a 10 um
  halo at a placement density of 0.40. Its fourth run, of the RTL that
  registers the port's inputs ahead of the table's lookups, mapped the port
  to 56,534 cells around the macros on a 335 um die and passed clock tree
  synthesis (+183.9 ps WC, 2,079 hold buffers) and global routing. Detailed
  routing grew to 21.2 GB at 90% of its first pass on four threads, and the
  kernel killed it at 22.2 GB. Its first three runs, of the RTL that acted on
  each lookup in the cycle of its input, missed setup by up to 744.1 ps WC
  through the table's lookups.
* ``hf_pnr_tracker`` as one top passed clock tree synthesis and global
  routing in its third run (18 write buffer macros at a 10 um halo, 20%
  utilization, density 0.40), and its detailed routing was killed at 18.2 GB
  and, resumed, at 14.2 GB with other builds on the machine. It was then
  split: ``hf_pnr_trk_wbuf`` holds the write buffer and its macros, and
  ``hf_pnr_tracker`` places it as a macro. The write buffer's detailed
  routing was killed at 23.2 GB at 20% of its first pass, so the tracker's
  top, which needs its abstract, has not run.
* ``hf_pnr_aes_dec`` was stopped after global routing, because the 80,475
  cells of ``hf_pnr_aes_enc`` had peaked at 22.4 GB in detailed routing and
  the decryptor has 104,813. The AES pipelines are not yet in the block.

Spaced rail vias (see Layout) lowered the peak of detailed routing by 23% and
36% on two small tops, and none of these four has been tried with them.

Gate-level checks
-----------------

The reset check runs the netlist of ``hf_pmc_pnr_top`` that ``make synth``
writes (``build/synth/hf_pmc_pnr_top/netlist.v``, Yosys with slang, mapped by
ABC to the WC Liberty files, hierarchy kept) in Icarus Verilog::

    make synth
    make gate-xreset

The cell models are written by Yosys from the platform's WC Liberty files
(``read_liberty``, then ``write_verilog``), because the platform has no
Verilog models of its standard cells, and the RAM macros run on the project's
own models in ``rtl/prim/macros``. Icarus starts every flop at X. The
testbench (``dv/gate/hf_gate_xreset_tb.sv``) runs three clocks with the reset
high and requires at least one of the outputs below to be unknown then, so
that a netlist that does not start from X fails. It asserts ``rst_ni`` for 10
clocks and releases it, with every input held
at a known idle value (no request, no credit, no port reset, AXI ready
asserted, no B or R beat, APB idle, MSI ready). From the release on it checks
in every clock for 4,000 clocks that the outputs below are 0 or 1, with one
APB read of offset 0 after 3,000 clocks, and it requires each host to get at
least one request credit.

=============================================================================================== ====================
Output                                                                                          Bits
=============================================================================================== ====================
``host_req_credit_o``, ``host_rsp_valid_o``, ``host_fatal_o``, ``host_port_rst_done_o``         one per host
``axi_aw_valid_o``, ``axi_w_valid_o``, ``axi_b_ready_o``, ``axi_ar_valid_o``, ``axi_r_ready_o`` one per subchannel
``apb_pready_o``, ``apb_pslverr_o``, ``msi_valid_o``                                            one each
=============================================================================================== ====================

Icarus runs its ``nodangle`` functor on every design by default. On this
netlist it grows faster than the netlist (198 s of a 234 s compile of one
subchannel slice, and the whole netlist did not finish in 25 minutes), so the
check compiles with a copy of Icarus's vvp target configuration that leaves
the functor out. The functor only removes signals that nothing drives or
reads, so the simulated logic is the same.

``make gate-xreset`` passes on the netlist of the release RTL (773,857
cells with 102 macros, 145,316 um^2, from the ``make synth`` run of Unit
results). Before the reset, 17 of the 21 output bits were unknown. After it,
all 84,044 output checks of 4,002 clocks found 0 or 1, the APB read was
answered and both hosts got request credits. The run took 21 minutes beside
``make gate-test``. It had passed the same way on the netlists of two
earlier trees (766,431 and 768,241 cells), where Icarus peaked at 12.4 and
12.9 GB in the compile.

The gate-level top-level test runs the top-level testbench at two hosts and
two subchannels against the reference model on the same netlist::

    make synth
    make gate-test

It builds the testbench with ``HF_TB_PNR`` and ``HF_TB_GATE`` defined, so that
it instantiates ``dv/gate/hf_gate_pmc_pnr_top.sv``. That wrapper packs the
port structs to the netlist's flat ports and stops elaboration if any port
width differs from the RTL. The target runs every test that
``dv/gate/pnr_tests.txt`` marks ``gate``, with
``dv/gate/pnr_known_issues.txt`` as its known failures, or the one test that
``GATE_TEST`` and ``GATE_SEED`` name. The same tests run on the RTL of
``hf_pmc_pnr_top`` with ``make test-top-pnr`` (``doc/verification.rst``,
Layout build tests).

Verilator's time on a netlist of cell instances grows with the square of the
instances in one module: one return buffer (147,030 cells) took 650 s, 488 s
of it in inlining, against 38 s for the 18,328 cells of the fast check, and
the whole netlist did not finish in 75 minutes. So ``scripts/gate_expand.py``
first writes each standard cell instance as the logic of its Liberty view,
in the netlist's own modules: a continuous assignment per output from the
pin's ``function``, and a register with its ``clocked_on``, ``next_state``,
``clear`` and ``preset`` for a flop. Cells with latches, state tables or
clock gating stop it.

Before the testbench builds, ``make gate-cells`` proves the written form of
every cell kind in the netlist equal to the kind's cell model, the one that
the reset check uses. It lists the kinds that the netlist instantiates and
writes two modules for each, one with an instance of the kind on its cell
model and one with the same instance passed through ``scripts/gate_expand.py``
itself. Yosys then proves each pair equal in one run: ``clk2fflogic`` turns
every flop into logic on a global clock, with the clock edge, clear and
preset as sampled inputs, so that the proof compares the active edge, the
asynchronous clear and preset and their priority when both are asserted, and
not only the next state. ``sat -tempinduct`` proves the miter of each pair
from a zero start. A kind with no Liberty cell, no cell model or no written
form fails the target, as does a proof that finds a difference or is not
decided within 12 steps. The RAM macros are listed and run on their own
models, as in the reset check. The build also proves the written form of one
whole module, the fast check of subchannel 0, equal to the same module on
the cell models (2,856 equivalence points), which covers the script's
reading of real instances and nets.

The netlist of the release RTL has 41 cell kinds besides its 102 macros, and
all 41 were proved in about 10 s:

======================================== ===== =========
Cell kinds                               Kinds Instances
======================================== ===== =========
Combinational                            39    631,674
Flop without clear or preset (DFFHQx4)   1     124,384
Flop with clear and preset (DFFASRHQNx1) 1     17,697
======================================== ===== =========

Every DFFASRHQNx1 instance has ``rst_ni`` on one of ``SETN`` and ``RESETN``
and a tie-high cell on the other. To show that the proof can fail, five
faults were planted once, each in a copy of one written form: an inverted
input of AO21x1, clear and preset swapped in DFFASRHQNx1, their priority
when both are asserted reversed, and the falling clock edge and an inverted
next state in DFFHQx4. Each failed its own kind's proof with a
counterexample, and the other 40 kinds stayed proved.

``make gate-test`` ran end to end on the same netlist of the release RTL
with ``JOBS=3 GATE_RUN_JOBS=3``, beside ``make gate-xreset`` and, for its
last minutes, a CI run. It took 20 minutes:

=========================================== ==========
Step                                        Time
=========================================== ==========
Verilator                                   422 s
C++ compile on three cores                  483 s
51 tests, three at a time                   about 150 s
=========================================== ==========

The cell kind proofs, the writing of the cells as logic and the proof of the
fast check of subchannel 0 (2,856 points proved, 0 unproved) took the rest.
All 51 tests marked ``gate`` ran: 50 pass, and ``throughput`` seed 16
fails as its known issue at 0.766 AXI commands per cycle per port (91,951
checks passed, the one failed check being the 0.85 target), because of the
128-entry tracker of this build. ``random`` seed 12 ended with 23,063 passed
checks. The RTL tests of this build (``make test-top-pnr``) were not run on
the release RTL, so the counts are not compared with them. Earlier netlists
(766,431 and 768,241 cells) gave the same outcome, with Verilator at up to
6.8 GB.
