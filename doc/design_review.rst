Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. A second review of the plan added five cases (R2-1 to R2-5), and a
review of the sparing stop added five more (R3-1 to R3-5). The table
keeps each case, its severity, the fix and the test or run that covers it.
Tests are named by make target and test name. A case whose unit is not built
yet names the rule that the specification now holds and says the test is
still to come.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A hashed line-order table under full load keeps unrelated lines
       locked, so write heads wait behind false conflicts and throughput
       falls to 0.56 to 0.70 of line rate.
     - high
     - The arbitration winner is compared with the full 32-bit line of
       every matching context and parks on the context it matched.
     - ``test-top`` throughput and same_line; ``test-sched`` line-order
       checker.
   * - DR-2
     - Readers of a hot shared line never leave a reader-free moment, so a
       parked write, scrub or sparing sequence waits forever.
     - high
     - A parked write-class head enters the pending list, and matching
       reads wait behind it.
     - ``test-sched`` read storm with a parked write (bounded progress).
       ``test-top`` storm_dr2: four hosts read one shared line at full rate
       while its demand scrub must write it back within 3,000 cycles and a
       sparing pass over it must end within 40,000 cycles.
   * - DR-3
     - A saturating reader count reaches zero with reads outstanding or
       never returns to zero.
     - high
     - No counter. Busy contexts are compared directly.
     - ``test-top`` same_line (more than 64 reads of one line, then a
       write); ``test-sched`` directed burst.
   * - DR-4
     - A host that returns no response credits fills all 64 write contexts
       of a subchannel, and every host stalls.
     - high
     - Per-host caps of 32 read and 16 write contexts per subchannel, and 8
       of each kept for internal sequences.
     - ``test-top`` withhold (seven hosts measured with and without the
       silent host); ``test-sched`` caps check.
   * - DR-5
     - With R held behind the corrector, each corrected line costs its
       full latency, a port reset misses its budget and one dead device
       drops every host to 12% of line rate.
     - high
     - Every line is written into its slot on arrival and released in R
       order by a pointer.
     - ``test-retpath`` rdbuf release order; ``test-top`` throughput_dead
       (one dead device in one rank of every subchannel) and corr_latency;
       ``test-corr`` accept rate and latency at one line every 4 cycles.
       ``test-top`` prst_corrector (a port reset while 201 of its reads wait
       behind the corrector).
   * - DR-6
     - A request times out in the ingress FIFO, its tag is reused, and the
       old request later binds the tag and answers the new one.
     - high
     - Tag generations travel with the request. A stale request is dropped
       before allocation, and a bind or response of an old generation is
       ignored.
     - ``test-host`` host_port timeout and reuse cases; ``test-top``
       timeout, and prst_pulse, prst_reg and prst_corrector, which reuse
       every tag outstanding at a port reset at once.
   * - DR-7
     - A port reset during an RMW either merges uncorrected bytes or strands
       the line lock.
     - high
     - An RMW that has issued its read always runs to the B of its
       write-back.
     - ``test-top`` prst_rmw_abort, prst_rmw_drain and prst_rmw_fatal on
       lines with a correctable error. Degraded ranks wait for the error
       manager, which marks failed devices.
   * - DR-8
     - A write reads its permission, stalls, and lands after the extent has
       been released and given to another host.
     - high
     - A revoke clears the permission held by requests between the
       permission read and allocation.
     - ``test-host`` firewall revoke cases and pool map release cases;
       ``test-top`` ext_stall_dr8 and ext_release_inflight; ``make model``
       extent model.
   * - DR-9
     - A release snapshot of every live entry is held up by an unrelated
       host that takes no responses.
     - medium
     - The snapshot covers only hosts with permission, and an entry leaves
       it when its memory access completes.
     - ``test-tracker`` snapshot cases; ``test-host`` pool map drain and
       timeout cases; ``test-top`` ext_withhold_dr9; ``make model`` extent
       model.
   * - DR-10
     - A sparing write-back error moves the watermark over a line still
       stored degraded.
     - medium
     - The watermark moves only on OKAY, see R2-3.
     - ``test-sparing`` (random, error storm): error responses on up to 30%
       of write-backs, every line below the watermark checked as stored
       spared. ``test-top`` spare_bresp: one SLVERR write-back under
       reordered B responses, the line written again and ``SPARE_ERR``
       logged.
   * - DR-11
     - In drain mode a low-weight host's reads wait behind the corrector
       and the reset misses 2,048 cycles.
     - medium
     - Drain mode issues queued writes and removes queued reads.
     - ``test-top`` prst_target_low, with prst_target_abort and
       prst_target_drain for the two modes.
   * - DR-12
     - The two-host, two-subchannel layout build is far above one flat run.
     - high
     - ``make synth`` reports every unit's cells before the layout flow is
       chosen.
     - ``make synth``, see :doc:`synthesis`.
   * - DR-13
     - Write buffer bank conflicts cost throughput.
     - medium
     - Counted in the throughput budget.
     - ``test-top`` throughput; ``test-tracker`` grant rate.
   * - R2-1
     - A host that takes no responses keeps its finished write contexts
       in line matching. Another host's reads park on them by false or
       real matches and its pipeline stalls for good.
     - high
     - A write context leaves matching at its B and a plain read context
       when its data is in the slot. The context stays allocated until its
       response leaves.
     - ``test-sched`` withheld-responses case; ``test-top`` withhold and
       ext_reassign_r21; ``make model`` pipeline model.
   * - R2-2
     - A one-bit generation wraps after two timeouts, and a stale read in
       the ingress FIFO binds the tag and answers the newest request.
     - high
     - Five-bit generations, and the tag's bound entry is invalidated at
       each acceptance.
     - ``test-host`` host_port two-timeouts case.
   * - R2-3
     - One sparing watermark with write-backs completing out of order gives
       some line the wrong layout.
     - high
     - The watermark advances only over a contiguous run of lines with OKAY
       responses. A line that completes early is read spared by its window
       bit and keeps its lock until that bit is visible (R3-1).
     - ``test-sparing``: completions in any order with error responses, each
       unlocked line checked to read in its stored layout and each OKAY
       unlock checked against the watermark. ``test-top`` spare_bresp:
       ``SPARE_MARK`` polled under reordered B responses and checked never
       to pass a line before its OKAY write-back. The rule is in
       :doc:`microarchitecture`.
   * - R2-4
     - A port reset ends before its old transactions drain, or never ends
       when started from the register.
     - high
     - Either request is latched. The port leaves reset only when the input
       is low, the register request is clear and the last old entry is
       freed.
     - ``test-top`` prst_pulse (a 20-cycle pulse) and prst_reg (register
       request), each followed by reuse of every old tag.
   * - R2-5
     - The Chien search covers 10 positions a cycle, so the corrector takes
       a line only every 8 cycles and one dead device overloads a
       subchannel.
     - high
     - Two Chien and Forney units take lines in turn, giving one line every
       4 cycles.
     - ``test-corr`` saturated phase (accept rate) and the phases at one
       line every 4 cycles; ``test-top`` throughput_dead.
   * - R3-1
     - A window bit set after the line's lock is released, or seen by the
       check stage only in the cycle of the release, lets a host read parked
       on the line issue in the degraded layout, and a host write store the
       line degraded that is then read spared.
     - high
     - The OKAY completion sets the bit while sparing holds the lock, and
       the unlock leaves two registers later, so the check stage sees the
       bit at least a cycle before the release.
     - ``test-sparing``: every unlock checked against the rank state of the
       cycle before, every new window bit checked to belong to a locked
       line, assertions ``a_bit_set_locked`` and ``a_unlock_after_bit``.
       ``make formal-layout``. ``test-top`` spare_stop and spare_stop_open.
   * - R3-2
     - A window bitmap that shifts with the watermark loses a bit that is
       set in the cycle the watermark moves.
     - high
     - The bitmap is indexed by the low bits of the line, like the engine's
       slots, and a watermark step clears only the passed bit.
     - ``test-sparing``: the window of every rank compared each cycle with
       one built from the stored lines, with publications at edges that
       step the watermark counted and required.
   * - R3-3
     - A pass that stops while write-backs are open marks the rank stopped
       first. The open write-backs land afterwards, spared with their bits
       clear.
     - high
     - A stopping pass issues nothing more, waits until every issued line
       has completed, sets the bit of each late OKAY and only then releases
       its locks, marks the rank stopped and raises ``HF_EV_SPARE_STOP``.
     - ``test-sparing`` (stop with a full window, stop among random errors,
       random stop): late OKAY completions required, the stop event checked
       to find no open sequence and no lock. ``test-top`` spare_stop and
       spare_stop_open.
   * - R3-4
     - A restart that issues the published lines again, or starts beyond
       them, lets the watermark overtake the engine or reuses a slot while
       its old sequence is open.
     - high
     - A restart resumes at the watermark. Published window lines enter as
       completed lines with no lock or context and are not issued again,
       the other window lines are issued again, then the lines after the
       window.
     - ``test-sparing`` (restart over published lines, restart after a
       random stop): no request for a stored spared line, issue count
       checked. ``test-top`` spare_restart_slow.
   * - R3-5
     - Software cannot tell which lines above the watermark are spared, so
       it cannot read a stopped rank's layout or lower ``SPARE_LIMIT``
       safely before a restart.
     - medium
     - ``RANK_STATE[23:16]`` shows the window bits beside ``SPARE_MARK``,
       stable while the rank is not running, and :doc:`interface` gives
       the layout rule with the window, published lines above a lowered
       limit included.
     - ``test-sparing`` (restart after lowering the limit): the watermark
       ends at the limit plus one and the bits above it stay set and
       stable. ``test-regs`` for the field. ``test-top`` spare_stop and
       spare_restart_slow read the field.
