Synthesis and layout
====================

The block is built for ASAP7 at 425 MHz (a 2,353 ps period). Two make targets
run outside CI. ``make synth`` maps every unit at full size to ASAP7 cells and
times it at the slow corner. ``make pnr`` takes the two-host two-subchannel
build through the OpenROAD flow.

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
eight ``hf_host`` slices, eight ``hf_subch`` slices, ``hf_pool_map``,
``hf_tracker`` and ``hf_rsp_switch``, which leaves out the glue in
``hf_pmc_top``. The ``hf_host`` slice is synthesized with ``HostId`` 0 and
stands for all eight. The two-host two-subchannel top (``hf_pmc_pnr_top``) is
synthesized for real, with its hierarchy kept.

Note that wherever ``hf_pmc_top`` drives a run-time setting from a constant,
synthesis of a top folds away logic that the units keep when they are
synthesized on their own.

Measured results
----------------

All figures in this table were measured by ``make synth``. Cells include the
RAM macros, and the area is the Liberty area of cells and macros before
placement. Slack is the WC setup slack after buffering. The RTL was still
changing while these runs were made, so run ``make synth`` again for current
figures.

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
     - 69,365
     - 9
     - 11,949
     - +1,134
   * - ``hf_rdbuf`` (with ``hf_corrector``)
     - 148,796
     - 22
     - 28,168
     - +1,075
   * - ``hf_rmw``
     - 12,609
     - 0
     - 2,125
     - +1,315
   * - ``hf_rsp_switch``
     - 42,329
     - 0
     - 5,895
     - +581
   * - ``hf_sched``
     - 107,727
     - 0
     - 16,533
     - +1,137
   * - ``hf_host_port``
     - 90,629
     - 0
     - 14,290
     - +679
   * - ``hf_addr_decode``
     - 4,556
     - 0
     - 655
     - +824
   * - ``hf_firewall``
     - 4,804
     - 4
     - 1,919
     - +1,072
   * - ``hf_pool_map``
     - 52
     - 0
     - 8
     - +1,483
   * - ``hf_host`` slice
     - 95,669
     - 4
     - 16,298
     - +590
   * - ``hf_subch`` slice
     - 182,143
     - 12
     - 31,942
     - +1,050

The ``hf_corrector`` figure was measured alone, and ``hf_rdbuf`` contains
it. The ``hf_subch`` figure above predates the corrector. The corrector's worst
path is one Berlekamp-Massey step, from the locator register through the
discrepancy and the update back to the register. Its cells are mostly XOR
networks (24,000 XNOR2 and 3,200 XOR2) and 5,800 flops.

``hf_tracker``, mapped module by module, has 218,176 cells with 72 macros, an
area of 49,527 um^2 and a slack of +787 ps after buffering (its worst path
runs from ``rd_req_i`` through a bank arbiter to ``rd_gnt_o``). Its flat
mapping did not finish within the time limit. The full-size top and the
two-host two-subchannel top were not measured. Eight of
each slice alone come to about 2.2 million cells, and with the tracker, the
pool map and the response switch the sum is about 2.48 million, well above the
0.8 million of the size budget.

Without buffering, every unit except the two ECC networks and ``hf_pool_map``
fails by 3 to 83 ns. Every such path that was inspected runs through a net with
540 to 2,800 loads. The deepest path seen has 24 gates after its launching
flop, in ``hf_host``.

Where the cells go
------------------

``make synth-kinds`` elaborates every part of the full-size sum without
mapping and counts its generic cells by kind, one bit each (a flop bit, a
two-input multiplexer, one bit of a comparator or of an XOR gate). These
counts are not mapped cells, but they show which kind of logic a slice is made
of.

.. list-table::
   :header-rows: 1

   * - Part
     - Bit cells
     - XOR networks
     - Multiplexers
     - Flops
     - Comparators
     - AND/OR and adders
   * - ``hf_subch`` slice
     - 186,220
     - 131,456
     - 21,174
     - 15,874
     - 7,722
     - 9,994
   * - ``hf_host`` slice
     - 54,831
     - 0
     - 18,537
     - 10,374
     - 12,939
     - 12,981
   * - ``hf_tracker``
     - 265,023
     - 0
     - 112,856
     - 21,372
     - 875
     - 129,920
   * - ``hf_rsp_switch``
     - 41,728
     - 0
     - 35,280
     - 4,480
     - 504
     - 1,464

In the subchannel slice the two constant XOR networks of the RS(80,64) code
(the encoder in ``hf_sched`` and the fast check in ``hf_rdbuf``) are the
largest block. They map to about 36,600 cells together, 20% of the slice, and
they are set by the code, so no size setting changes them. The rest of the
slice is the line-order check (192 line signatures of 32 bits in flops, each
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

The 2.2 million cells against the 0.8 million of the plan are therefore mostly
the ECC networks (about 290,000 cells for eight subchannels), flop tables that
are read at a few places per cycle, and the crossbars between hosts, tracker
banks and subchannels (``hf_rsp_switch`` and the read and write steering of the
tracker's write buffer). The crossbars and the ECC networks follow from the
architecture. The tables below can shrink.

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
       cycle before use.
     - Two ``fakeregfile_64x64`` macros behind ``hf_ram_1r1w``, each read one
       cycle early from the value that feeds the address register. A record
       is written only at issue and read only while its context is busy, so a
       read never meets a write of the same context. Latency and throughput
       stay the same, and about 2,000 flops and their 64-input multiplexers go
       per subchannel. ``hf_ram_1r1w`` keeps arrays of up to 4,096 bits in
       flops today, so it needs a parameter that selects the macro for a
       smaller array.
     - proposed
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
     - Each 128 x 576 write buffer bank of the tracker costs 8,686 cells
       around its nine macros, 2,312 of them flops, so the eight banks add
       about 69,000 cells of wrapper logic.
     - Find which registers and multiplexers of the wrapper's tiling cause
       this and remove those that the macro's own timing does not need.
     - found by ``make synth`` on ``hf_tracker``, not yet examined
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
machines, so the layout runs at two hosts and two subchannels. The wrapper
``syn/pnr/hf_pmc_pnr_top.sv`` instantiates ``hf_pmc_top`` with the shipped
configuration cut to ``NumHosts`` = 2 and ``NumSubch`` = 2. Run it with::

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
     - slang front end, ``-noabc``, hierarchical, no full-adder map
   * - Macros
     - fakeram7 and fakeregfile LEF and Liberty views from the platform
   * - Macro halo
     - 2 um by 2 um

The fakeram7 and fakeregfile macros have one Liberty view, which is used at
both corners. Their GDS is empty, which ``GDS_ALLOW_EMPTY`` accepts.

A layout of this size takes hours and most of the machine's memory. Start it
in the background on a clean copy of the repository and keep other builds
small while it runs. The results of a layout run are written to
``build/pnr/reports`` and ``build/pnr/logs``. The release criteria (every net
routed, no router DRC violation, no negative setup or hold slack at either
corner) are read from those reports.

The layout build reduces only the host and subchannel counts. Every other
size (tags, tracker entries, contexts, queue depths) is the shipped one. No
reduction of those sizes would make the build fit, because the two ECC
networks of one subchannel alone map to 36,567 cells (``hf_ecc_enc`` and
``hf_ecc_check`` in the table above), so two subchannels need 73,000 cells
before any other logic.

Does it fit one layout run? No. About 30,000 cells route in an hour on these
machines, and 60,000 cells on ASAP7 take about 18 GB of the 24 GB. From the
slices measured by ``make synth``, the two-host two-subchannel build holds
about 2 x 95,669 + 2 x 182,143 cells plus the tracker and the response switch,
well over 550,000 cells. The layout must therefore run unit by unit, which
the requirements allow past 40,000 cells, and units over 60,000 cells
(``hf_sched``, ``hf_rdbuf``, ``hf_host_port``) need the reductions listed
above or a split along their own submodules first.

The layout flow's own synthesis of the two-host two-subchannel build
(``make pnr PNR_TARGET=synth``) was stopped unfinished after two hours on a
loaded machine, so it gives no cell count yet. It had reached the ABC mapping
of the second ``hf_host_port``, and the first one alone had taken about an
hour. Note that the flow names each slice instance as its own module (for
example ``hf_host_port$hf_pmc_pnr_top.u_pmc.g_host[0].u_host.u_port``), so
``SYNTH_HIERARCHICAL`` maps every slice instance on its own instead of once
per kind of slice. No layout run has been made.
