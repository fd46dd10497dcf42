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

``hf_tracker`` was not measured, because its mapping did not finish within the
time limit (it has about 306,000 generic cells before mapping). The full-size
top and the two-host two-subchannel top were not measured either. Eight of
each slice alone come to about 2.2 million cells, well above the 0.8 million
of the size budget.

Without buffering, every unit except the two ECC networks and ``hf_pool_map``
fails by 3 to 83 ns. Every such path that was inspected runs through a net with
540 to 2,800 loads. The deepest path seen has 24 gates after its launching
flop, in ``hf_host``.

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

No layout run has been made. Note that at the unit sizes above the
two-host two-subchannel build has several hundred thousand cells, which is
far more than these machines can lay out in one run.
