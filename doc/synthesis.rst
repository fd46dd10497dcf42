Synthesis and layout
====================

The block is built for ASAP7 at 425 MHz (a 2,353 ps period). Two make targets
run outside CI. ``make synth`` maps every unit at full size to ASAP7 cells and
times it at the slow corner. ``make pnr`` takes a reduced build with two
hosts and two subchannels through the OpenROAD flow.

Both targets need Yosys with ``read_slang``, OpenSTA (``sta``), OpenROAD and
the OpenROAD flow scripts, with ``FLOW_HOME`` pointing at the flow folder that
holds ``platforms/asap7``.

Unit synthesis
--------------

Run it from the repository root::

    make synth

The units are listed in ``syn/units.txt``, one line each, with the module
name, the number of instances that the full-size sum takes of it (0 for a unit
that a slice already contains) and its mapping. To add a unit, for example the
corrector inside ``hf_subch``, you add one line::

    hf_corrector    0  flat

On a shared machine, limit the parallel runs, for example
``make synth SYNTH_JOBS=3``.

Each unit is elaborated from ``rtl/hf_pmc.f`` with ``SYNTHESIS`` defined and
its assertions left out, flattened and mapped by ABC against the WC corner
Liberty files (RVT, SS, 0.63 V, 100 C) with a 2,353 ps delay target. The RAM
macros behind ``hf_ram_1p`` and ``hf_ram_1r1w`` are black boxes taken from the
platform's Liberty views, so their area counts and their pins are timed, but
their contents are not synthesized. The units run in parallel (``SYNTH_JOBS``,
8 by default), and each run is stopped after ``SYNTH_TIMEOUT`` seconds (2,700
by default).

Every unit is then timed twice against an ideal 2,353 ps clock with input and
output delays of 20% of the period:

* OpenSTA on the netlist as synthesis wrote it (``raw slack``). Synthesis
  leaves nets unbuffered, so a stall or valid signal that drives a thousand
  flops shows several nanoseconds on this path.
* OpenROAD after ``repair_design`` has buffered the high fanout nets, still
  without placement or wire load (``slack``). This is the figure to judge a
  pipeline stage by.

The asynchronous reset is left out of both checks because it is unbuffered
until placement.

Results go to ``build/synth``. ``report.txt`` holds the table, and each unit
has its own folder.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``report.txt``
     - Cells, macros, area and slack of every unit, the full-size top and the
       memories over 4,096 bits
   * - ``UNIT/stat.txt``
     - Cell count by type and area
   * - ``UNIT/netlist.v``
     - Mapped netlist
   * - ``UNIT/sta_path.txt``
     - Worst unbuffered setup path
   * - ``UNIT/sta_buffered_path.txt``
     - Worst setup path after buffering
   * - ``UNIT/memories.txt``
     - Inferred memories over 4,096 bits, which the layout flow refuses
   * - ``UNIT/synth.log``
     - Yosys log

A unit that is missing, does not elaborate, runs out of time or cannot be
timed is listed as FAILED and the target exits with an error. A failed unit
is run again on the next ``make synth``, and a unit that passed is run again
once a source or script changes.

A unit marked ``hier`` keeps its submodules and is mapped one module at a
time, as the layout flow maps with ``SYNTH_HIERARCHICAL``. ``hf_tracker`` is
mapped this way because its flat netlist (about 306,000 generic cells before
mapping) did not finish in ABC within ``SYNTH_TIMEOUT``. Its write buffer,
release snapshot, find-first-set and arbiters are then mapped on their own.

The full-size top is not synthesized in one piece. Its size is the sum of
the units with a non-zero count in ``syn/units.txt``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Contains
   * - ``hf_host``
     - 8
     - ``hf_host_port`` (with ``hf_ingress_fifo`` and ``hf_host_contain``),
       ``hf_addr_decode``, ``hf_firewall``
   * - ``hf_subch``
     - 8
     - ``hf_sched`` (with ``hf_ecc_enc``), ``hf_rdbuf`` (with
       ``hf_ecc_check`` and ``hf_corrector``), ``hf_rmw``
   * - ``hf_bg_arb``
     - 8
     -
   * - ``hf_tracker``
     - 1
     - ``hf_trk_wbuf``, ``hf_trk_snap``
   * - ``hf_pool_map``
     - 1
     - ``hf_ext_mgr``
   * - ``hf_rsp_switch``
     - 1
     -
   * - ``hf_scrubber``
     - 1
     -
   * - ``hf_sparing``
     - 1
     -
   * - ``hf_err_mgr``
     - 1
     - ``hf_err_count``, ``hf_err_poison``, ``hf_err_evq``
   * - ``hf_regs``
     - 1
     -

The sum leaves out the glue in ``hf_pmc_top``. The ``hf_host`` slice is
synthesized with ``HostId`` 0 and stands for all eight. The reduced layout top
(``hf_pmc_pnr_top``) is synthesized for real, with its hierarchy kept. The
submodules of ``hf_sched`` and ``hf_corrector`` have no line of their own.

Note that wherever ``hf_pmc_top`` drives a run-time setting from a constant,
synthesis of a top folds away logic that the units keep when they are
synthesized on their own.

Measured results
----------------

All figures in this table were measured by ``make synth``. Cells include the
RAM macros, and the area is the Liberty area of cells and macros before
placement. Slack is the WC setup slack after buffering. Every unit meets the
2,353 ps clock after buffering, so no failing path is left to fix.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um^2)
     - Slack (ps)
   * - ``hf_ecc_enc``
     - 18,239
     - 0
     - 3,195
     - +1,350
   * - ``hf_ecc_check``
     - 18,328
     - 0
     - 3,167
     - +1,074
   * - ``hf_corrector``
     - 67,390
     - 9
     - 11,697
     - +1,143
   * - ``hf_rdbuf`` (with ``hf_corrector``)
     - 145,985
     - 23
     - 28,172
     - +1,055
   * - ``hf_rmw``
     - 12,719
     - 0
     - 2,160
     - +1,241
   * - ``hf_sched``
     - 111,364
     - 0
     - 17,140
     - +856
   * - ``hf_subch`` slice
     - 273,051
     - 22
     - 47,606
     - +978
   * - ``hf_ingress_fifo``
     - 229
     - 0
     - 33
     - +1,533
   * - ``hf_host_contain``
     - 89
     - 0
     - 14
     - +1,268
   * - ``hf_host_port``
     - 62,223
     - 10
     - 11,882
     - +754
   * - ``hf_addr_decode``
     - 4,556
     - 0
     - 655
     - +824
   * - ``hf_firewall``
     - 4,650
     - 4
     - 1,904
     - +1,023
   * - ``hf_host`` slice
     - 69,506
     - 14
     - 14,185
     - +727
   * - ``hf_tracker`` (hierarchical)
     - 212,533
     - 72
     - 49,116
     - +787
   * - ``hf_rsp_switch``
     - 42,329
     - 0
     - 5,895
     - +581
   * - ``hf_ext_mgr``
     - 2,490
     - 14
     - 5,162
     - +1,249
   * - ``hf_pool_map`` (with ``hf_ext_mgr``)
     - 2,664
     - 14
     - 5,181
     - +1,325
   * - ``hf_bg_arb``
     - 85
     - 0
     - 8
     - +1,227
   * - ``hf_scrubber``
     - 18,360
     - 0
     - 2,901
     - +768
   * - ``hf_sparing``
     - 7,140
     - 0
     - 972
     - +1,095
   * - ``hf_err_count``
     - 5,705
     - 3
     - 1,647
     - +898
   * - ``hf_err_poison``
     - 550
     - 2
     - 638
     - +1,041
   * - ``hf_err_evq``
     - 14,075
     - 0
     - 2,280
     - +1,256
   * - ``hf_err_mgr``
     - 37,210
     - 5
     - 7,132
     - +740
   * - ``hf_regs``
     - 33,772
     - 0
     - 5,436
     - +1,152

Every unit that tiles macros behind ``hf_ram_1r1w`` was measured again after
the change to that wrapper listed under Proposed reductions: the two slices,
``hf_rdbuf``, ``hf_corrector``, ``hf_host_port``, ``hf_firewall``,
``hf_tracker`` and the error manager with its counter and poison tables. The
other units do not use the macro tiling, and their first figures stand.
``hf_rdbuf`` was measured once more after its write records moved into a
macro (the write-record row under Proposed reductions). The ``hf_subch`` slice
and the full-size sum were not measured again after that change, so they still
hold the flops that it removed, about 11,600 cells per subchannel.

``hf_subch`` contains the corrector, inside ``hf_rdbuf``, and the ECC networks
of ``hf_sched`` and ``hf_rdbuf``. The corrector's worst path is one
Berlekamp-Massey step, from the locator register through the discrepancy and
the update back to the register. Its cells are mostly XOR networks (23,958
XNOR2 and 3,044 XOR2) and 5,588 flops. The tightest unit is ``hf_rsp_switch``
(+581 ps, from ``host_open_i`` through the grant to ``gnt_valid_o``), followed
by the host slice (+727 ps, from the switch response into the response credit
count).

``hf_tracker`` is mapped module by module, because its flat netlist did not
finish in ABC within ``SYNTH_TIMEOUT``. Its write buffer, release snapshot,
find-first-set and arbiters are mapped on their own, so constants from the
tracker do not reach them (see the write buffer row under Proposed
reductions). Every other unit above finished flat, including ``hf_subch``.

The full-size sum is 3,095,144 cells with 379 macros and an area of
571,026 um^2, which is far above the 0.8 million cells of the size budget. The
subchannel slices make up 2.2 million of it, the host slices 556,000 and the
tracker 213,000. The response switch adds 42,000, and the error manager,
register block, scrubber, sparing engine, pool map and the eight background
arbiters add 100,000 together.

Without buffering, 16 of the 25 units fail, by 13 ps (``hf_pool_map``) up to
41 ns (``hf_regs``). The worst unbuffered path of each of them runs through a
net with 192 to 7,315 loads. The largest is one address decode term of the
register block. The two ECC networks, ``hf_ingress_fifo``,
``hf_host_contain``, ``hf_ext_mgr``, ``hf_bg_arb``, ``hf_scrubber``,
``hf_err_count`` and ``hf_err_poison`` pass without buffering.

Where the cells go
------------------

``make synth-kinds`` elaborates every part of the full-size sum without
mapping and counts its generic cells by kind, one bit each (a flop bit, a
two-input multiplexer, one bit of a comparator or of an XOR gate). These
counts are not mapped cells, but they show which kind of logic a slice is made
of. The last column also holds the few cells of no listed kind.

.. list-table::
   :header-rows: 1

   * - Part
     - Bit cells
     - XOR networks
     - Multiplexers
     - Flops
     - Comparators
     - AND/OR and adders
   * - ``hf_host`` slice
     - 60,091
     - 0
     - 22,171
     - 10,388
     - 12,939
     - 14,593
   * - ``hf_subch`` slice
     - 405,679
     - 264,679
     - 81,455
     - 23,186
     - 8,555
     - 27,804
   * - ``hf_pool_map``
     - 5,383
     - 0
     - 4,431
     - 378
     - 132
     - 442
   * - ``hf_rsp_switch``
     - 41,728
     - 0
     - 35,280
     - 4,480
     - 504
     - 1,464
   * - ``hf_tracker``
     - 281,415
     - 0
     - 112,856
     - 21,380
     - 875
     - 146,304
   * - ``hf_bg_arb``
     - 49
     - 0
     - 36
     - 2
     - 4
     - 7
   * - ``hf_scrubber``
     - 7,232
     - 0
     - 1,592
     - 2,080
     - 528
     - 3,032
   * - ``hf_sparing``
     - 4,026
     - 0
     - 2,044
     - 1,260
     - 349
     - 373
   * - ``hf_err_mgr``
     - 15,675
     - 0
     - 7,239
     - 1,523
     - 1,130
     - 5,783
   * - ``hf_regs``
     - 36,767
     - 0
     - 27,044
     - 8,032
     - 528
     - 1,163

In the subchannel slice the two constant XOR networks of the RS(80,64) code
(the encoder in ``hf_sched`` and the fast check in ``hf_rdbuf``) are the
largest block. They map to about 36,600 cells together, 13% of the slice, and
they are set by the code, so no size setting changes them. The corrector
adds 67,390 cells. The rest of the slice is the line-order check (192 line
signatures of 32 bits in flops, each
compared with the arbitration winner every cycle), the eight host queues, the
FIFOs of ``hf_rdbuf`` and the 512-bit merge of ``hf_rmw``. Note that ASAP7 has
no flop with an enable, so every flop of a table that is written in place also
costs a two-input multiplexer.

In the host slice the 256-entry tag table dominates. Its generation and state
bits are read at five or six places per cycle (request, check, bind, error
response, switch response and timeout sweep), each read is a 256-input
multiplexer, and each per-tag update is a tag decoder. The address decoder and
the firewall are small.

The tracker is made of its steering. Each bank's write data is an AND-OR
over the eight hosts' take data (576 bits each), each subchannel's read data
is an eight-input multiplexer over the banks, and the pool keeps five
1,024-bit vectors (free, offered and three owner planes) with their decoders.
The response switch is a crossbar of eight return paths to eight hosts.

The 3.1 million cells against the size budget of 0.8 million are therefore
mostly the correctors (about 540,000 cells for eight subchannels), the ECC
networks (about 290,000), flop tables that are read at a few places per
cycle, and the crossbars between hosts, tracker banks and subchannels
(``hf_rsp_switch`` and the read and write steering of the tracker's write
buffer). The crossbars and the ECC networks follow from the architecture. The
tables below can shrink.

Proposed reductions
-------------------

Each row names a table or network, the file that holds it and the change. A
row is marked done only when its change is in the RTL and its unit and
top-level tests pass.

.. list-table::
   :header-rows: 1

   * - File
     - Finding
     - Proposed change
     - State
   * - ``rtl/subch/hf_rdbuf_wrec.sv``
     - ``wr_rec_q`` holds 64 write records in flops and is read at two places
       (``b_rec`` and ``cpl_rec_o``), both at an address that is registered one
       cycle before use. The completion address is registered inside
       ``hf_rdbuf_release`` (``s1_cpl_data_q``), and the value that feeds it
       reaches no port.
     - The B path reads the record together with the line of the write
       context from one ``fakeregfile_64x64`` macro (64 x 60 bits, set by
       ``ForceMacro`` of ``hf_ram_1r1w``), addressed by the AXI identifier
       as B arrives. This replaces the 64 x 32 line array in flops and the
       64-input multiplexer of ``b_rec``. A record is written only at issue
       and B arrives only for a busy context, so a read never meets a write
       of the same context. The completion copy stays in flops until
       ``hf_rdbuf_release`` gives the granted context one cycle earlier on a
       new port. Latency and throughput are unchanged.
     - done for the B path (``hf_rdbuf`` from 157,634 to 145,985 cells,
       24,013 to 21,722 flops, 22 to 23 macros, 29,637 to 28,172 um^2, slack
       +1,055 ps as before, ``make synth`` of ``hf_rdbuf`` alone), completion
       copy proposed
   * - ``rtl/subch/hf_rdbuf_slots.sv``, ``hf_rdbuf_release.sv`` and
       ``hf_rdbuf_wrec.sv``
     - The order FIFO (128 x 11 bits), the merge FIFO (128 x 7 bits), the
       background free FIFO (64 x 6 bits) and the per-host ready and
       completion FIFOs are ``hf_fifo`` instances in flops, each with one push
       and one pop per cycle.
     - A FIFO primitive in ``rtl/prim`` that keeps its body in a macro behind
       ``hf_ram_1r1w`` and its head in a register, with a bypass for a push
       into an empty FIFO so that the latency does not change. The order and
       merge FIFOs (2,300 flops per subchannel) fit one 128-word macro each.
       The per-host FIFOs are too small for a macro and stay in flops.
     - proposed
   * - ``rtl/subch/hf_sched_ctx.sv``
     - Every read and write context keeps its full 32-bit line address for the
       line-order check (6,144 flops and 192 comparators of 32 bits per
       subchannel).
     - Keep a 16-bit signature, which the architecture allows (false matches
       stay below 1% at full load). This halves the flops and comparators of
       the check. A false match only parks a command until the context frees.
     - proposed
   * - ``rtl/host/hf_host_port.sv``
     - ``tag_gen_q`` (256 x 5 bits) is read at five places per cycle
       (request, check, bind, error response and switch response), and the
       busy, pending and bound bits at up to six. ``tag_entry_q`` (256 x 10
       bits) is read only at the switch response.
     - Not moved. A RAM read adds a cycle on the request and response paths,
       and the unloaded read latency is 17 of its 20 cycles. ``tag_entry_q``
       could move to a ``fakeregfile_64x64`` pair if the switch response is
       looked up one cycle earlier from the switch grant.
     - proposed
   * - ``rtl/prim/hf_ram_1r1w.sv``
     - Each 128 x 576 write buffer bank of the tracker cost 8,686 cells with
       its nine macros. The wrapper writes one cycle late and forwards the
       pending bits to a read of the same word, because the macro gives no
       defined result for a word read and written on the same edge. That
       takes four 576-bit registers (pending data and mask, forwarded data and
       mask), 2,312 flops in all. The pending registers also had a load
       enable, which costs a multiplexer per bit on ASAP7. The macro's own
       timing needs none of these registers, since it registers its address,
       data and mask itself.
     - The pending data and mask now load on every edge, because they are
       used only while the pending valid is set. A bank dropped to 6,369
       cells and ``hf_tracker`` from 231,103 to 212,533 cells (slack
       +787 ps, as before) when the address loaded on every edge as well.
       The address got its enable back, about seven multiplexers per bank,
       because the equivalence proof of mutant M016 needs it (see
       :doc:`mutants`), and the tracker was not measured again after that.
       Latency and behaviour are unchanged.
       The two mask registers remain because the hierarchical mapping keeps
       the wrapper apart from the tracker's constant all-ones mask. A
       parameter for whole-word writes, set by ``hf_trk_wbuf``, would remove
       them, about 1,150 flops per bank.
     - pending data and mask registers applied (unit, top-level and mutant
       runs of ``make ci`` pass), whole-word parameter proposed
   * - ``rtl/core/hf_tracker.sv``
     - The write data of each bank is an AND-OR over all eight hosts, although
       bank b is offered only to host b minus ``rot_q``.
     - Steer the take data with a rotation by ``rot_q`` (three multiplexer
       levels per bit instead of an eight-input AND-OR). This replaces about
       70,000 bit cells with about 14,000.
     - proposed, not applied because the tracker's equivalence proof and the
       top-level tests could not be rerun in the time given

Layout
------

The full-size design is far beyond what one layout run can route on these
machines, so the layout runs a reduced build. The wrapper
``syn/pnr/hf_pmc_pnr_top.sv`` instantiates ``hf_pmc_top`` with the shipped
configuration and overrides the fields below. Every other field, the clock and
the SDC are the shipped ones.

.. list-table::
   :header-rows: 1

   * - Field
     - Shipped
     - Layout
   * - ``NumHosts``
     - 8
     - 2
   * - ``NumSubch``
     - 8
     - 2
   * - ``IngressDepth``
     - 16
     - 4
   * - ``RspCreditMax``
     - 32
     - 8
   * - ``ErrRspDepth``
     - 4
     - 2
   * - ``TrkEntries``
     - 1,024
     - 128
   * - ``TrkBanks``
     - 8
     - 2
   * - ``TrkReserved``
     - 32
     - 8
   * - ``TrkHostMax``
     - 256
     - 64
   * - ``HostQDepth``
     - 8
     - 4
   * - ``PendingDepth``
     - 4
     - 2
   * - ``EventDepth``
     - 64
     - 16
   * - ``PoisonDepth``
     - 256
     - 32
   * - ``SpareInFlight``
     - 8
     - 2

The read and write context counts stay at 128 and 64 because ``hf_rdbuf``
numbers its contexts with the full ``HF_RCTX_W`` and ``HF_WCTX_W``. The
256-entry tag table of each host port is set by ``HF_TAG_W``, which is not a
configuration field, so it stays too. The ECC networks, the corrector and the
512-bit data paths do not depend on any size.

Check the reduced top before a layout run::

    make pnr-check

It runs slang, the Yosys elaboration check of ``make elab`` and Verilator
``-Wall`` on ``hf_pmc_pnr_top``. Slang and Yosys pass (no latch, loop,
undriven or multiply driven net). Verilator reports nine WIDTHTRUNC warnings,
so the target fails. In ``hf_rdbuf``, ``hf_sparing`` and ``hf_regs`` a host
or subchannel number of the full 3-bit width indexes a vector of two entries.
The same nine warnings appear when only the host and subchannel counts are
reduced, so the other reductions add none. They are fixed by cutting the index
to the configured width in those files.

Run the layout with::

    make pnr

The flow runs in ``build/pnr`` from ``syn/pnr/config.mk`` and
``syn/pnr/constraint.sdc``. ``PNR_TARGET`` picks the flow step to stop at
(``finish`` by default, for example ``PNR_TARGET=synth`` or
``PNR_TARGET=grt``).

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Clock
     - ``clk_i``, 2,353 ps
   * - Input delay
     - 470.6 ps max, 117.65 ps min, on every input but the clock
   * - Output delay
     - 470.6 ps max, 117.65 ps min, on every output
   * - Corners
     - WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C)
   * - Synthesis
     - slang front end, ``-noabc``, hierarchical, no full-adder map, ABC area
       script
   * - Macros
     - fakeram7 and fakeregfile LEF and Liberty views from the platform
   * - Macro halo
     - 2 um by 2 um

The fakeram7 and fakeregfile macros have one Liberty view, which is used at
both corners. Their GDS is empty, which ``GDS_ALLOW_EMPTY`` accepts. The
flow's ABC speed script repeats its mapping five times, and with it one host
port alone took about an hour, so the layout build maps with the area script
(``ABC_AREA``). Timing is then repaired by the flow after placement.

A layout of this size takes hours and most of the machine's memory. Start it
in the background on a clean copy of the repository and keep other builds
small while it runs. The results of a layout run are written to
``build/pnr/reports`` and ``build/pnr/logs``. The release criteria (every net
routed, no router DRC violation, no negative setup or hold slack at either
corner) are read from those reports.

Note that the flow names each slice instance as its own module (for example
``hf_host_port$hf_pmc_pnr_top.u_pmc.g_host[0].u_host.u_port``), so
``SYNTH_HIERARCHICAL`` maps every slice instance on its own instead of once
per kind of slice.

Layout results
~~~~~~~~~~~~~~

The flow's synthesis of the reduced build (``make pnr PNR_TARGET=synth``)
finished its mapping and statistics after 3,825 s on a loaded machine, and
the whole run took 3,900 s. Its
netlist write was cut short because the disk filled up, so the next step,
which reads the netlist into OpenROAD, failed and no layout step was started.
The figures below come from the flow's ``synth_stat.txt`` report, which is
written before the netlist.

The reduced build maps to 1,093,363 cells with 78 macros and an area of
168,495 um^2, of which 87,000 cells are buffers that the ABC script inserts.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Share
   * - Two ``hf_subch`` slices
     - 712,815
     - 65.2%
   * - Two ``hf_host`` slices
     - 245,377
     - 22.4%
   * - ``hf_err_mgr``
     - 44,193
     - 4.0%
   * - ``hf_regs``
     - 35,731
     - 3.3%
   * - ``hf_tracker``
     - 34,421
     - 3.1%
   * - ``hf_rsp_switch``
     - 6,571
     - 0.6%
   * - ``hf_scrubber``
     - 6,048
     - 0.6%
   * - ``hf_sparing``
     - 3,226
     - 0.3%
   * - Glue in ``hf_pmc_top``
     - 2,540
     - 0.2%
   * - ``hf_pool_map``
     - 2,441
     - 0.2%

One subchannel slice holds 356,000 cells (``hf_sched`` 121,476,
``hf_rdbuf`` 127,140 without its corrector, the corrector 90,343 and
``hf_rmw`` 14,497), and one host slice 123,000, of which ``hf_host_port`` is
107,998. These are more than the full-size unit figures above, mostly
because of the flow's ABC script. ``make synth`` maps the same reduced top,
also module by module, to 822,248 cells with 78 macros and 146,100 um^2, with
a slack of +769 ps after buffering. Both runs were made before the change to
``hf_ram_1r1w``.

The reduced build does not fit one layout run. About 30,000 cells route in an
hour here, and 60,000 cells take about 18 GB of the 24 GB, so the build is
18 times over the memory limit, and one subchannel slice alone is six times
over it. The reductions only shrank the tracker (34,421 cells) and some
queues. The slices are set by sizes that no configuration field reaches (the
ECC networks, the corrector, the tag table and the 512-bit data paths), so a
layout must go unit by unit, and ``hf_sched``, ``hf_rdbuf``, the corrector
and ``hf_host_port`` each need the reductions above or a split along their
own submodules first.

Note that a RAM of 4,096 bits or less is kept in flops by the wrappers. At the
reduced sizes the ingress FIFO (21,440 cells per host), the poison list (8,610
cells) and, through the subchannel count, the error counter table (19,806
cells) fall under that limit and leave their macros, so they add cells
instead of saving them. Leave ``IngressDepth`` and ``PoisonDepth`` at their
shipped values in the next attempt.
