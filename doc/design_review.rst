Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. A second review of the plan added five cases (R2-1 to R2-5), and a
review of the sparing window added five more (R3-1 to R3-5). The input
stages of the host port were reviewed from the two specifications alone,
which added ten cases (R4-1 to R4-10). None of these ten was a fault in the
RTL, and each was fixed in the specifications. The inline encryption plan was
reviewed the same way, which added four cases (E-1 to E-4), whose tests are
only partly written because the encryption units are not yet connected. The table keeps
each case with its severity, the fix that the design carries and the tests
or runs that cover it.

A test is named by its make target and then by the name of a top-level test
in ``dv/tests/top_tests.txt``, of a unit test or of a task in the unit
testbench, each in double backquotes. A case that a unit testbench names in
its output is given in quotes. You can check that every name in the table
exists with ``scripts/check_review_tests.py``. The script does not check
that a test passes or that it checks what its row says.

Every unit test, top-level test, assertion and proof that the table names
passed in the latest full ``make ci`` of the release RTL, on both builds
where a test runs on both. ``make model``, ``make synth`` and ``make pnr``
are not part of CI. The two Murphi models pass on their present versions
(see Protocol models). DR-12 is covered by ``make synth`` and ``make pnr``
only, and the layout of the two-host, two-subchannel build does not yet pass
for every layout top (see Synthesis and layout, Layout results).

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
     - ``test-top`` ``throughput``, and ``same_line``, in which every host
       writes and reads one line in each order, partial writes included.
       ``test-sched`` "random" and every other scenario, which check the
       line order at each AXI command.
   * - DR-2
     - Readers of a hot shared line never leave a reader-free moment, so a
       parked write, scrub or sparing sequence waits forever.
     - high
     - A parked write-class head enters the pending list, and matching
       reads wait behind it.
     - ``test-sched`` "dr2": a write and a partial write must issue within
       400 cycles under a two-host read storm on their line.
       ``test-subch`` ``storm_one``: a scrub and a sparing request on a line
       that six hosts read, with the bounded-progress assertion
       ``a_bg_progress``. ``test-top`` ``storm_dr2``: four hosts read one
       shared line at full rate while its demand scrub must write it back
       within 3,000 cycles and a sparing pass over it must end within
       40,000 cycles. ``make model`` ``hf_pipeline.m``.
   * - DR-3
     - A saturating reader count reaches zero with reads outstanding or
       never returns to zero.
     - high
     - No counter. Busy contexts are compared directly.
     - ``test-sched`` "dr3": more than 64 reads in flight on one line, then
       writes, checked for order. ``test-top`` ``same_line`` (70 reads of
       one line, then a write).
   * - DR-4
     - A host that returns no response credits fills all 64 write contexts
       of a subchannel, and every host stalls.
     - high
     - Per-host caps of 32 read and 16 write contexts per subchannel, and 8
       of each kept for scrub and sparing. A write context stays busy until
       its completion has left the host port, and a read context until its
       line has. Every host keeps 8 read and 4 write contexts of each
       subchannel and takes more only while it is open (the block holds a
       response credit of it that no response has taken, or its port
       retires) and more are free than the others can still claim, and it
       holds at most 60 read contexts and is owed at most 28 writes of a
       subchannel. A write context is freed at B and a tracker entry when
       the memory access completes, so finished writes that wait for a
       host's credits hold only that host's completion queue. A closed host
       also has at most 32 requests in the block. Reads keep their contexts
       until their responses leave (known issue, ``silent_fill_four_rd_busy``). A parked write
       of a host that these limits keep back gives up its pending place. The
       return buffer's per-host queues are sized to the most a host can hold
       (60 and 28), not to the reset caps.
     - ``test-top`` ``withhold``: throughput and read latency of the seven
       other hosts measured with and without the silent host.
       ``test-top`` ``silent_wr``, ``silent_rd``, ``silent_mix`` and
       ``silent_three``: three or four silent hosts beside writing, reading
       and mixed hosts, whose rate must stay within 10%.
       ``silent_rd_busy``, ``silent_wr_busy``, ``silent_three_rd_busy`` and
       ``silent_three_wr_busy``: the same on an 80-cycle memory with every
       host issuing on each request credit, and ``silent_one_rd_busy``,
       ``silent_one_wr_busy``, ``silent_mix_busy``, ``silent_ptl_rd_busy``,
       ``silent_ptl_wr_busy``, ``silent_seven_rd_busy`` and
       ``silent_seven_wr_busy`` in other shapes of that load.
       ``silent_first_wr_busy`` (two seeds), ``silent_first_three_wr_busy``,
       ``silent_first_four_wr_busy``, ``silent_first_four_rd_busy``,
       ``silent_late_four_wr_busy``, ``silent_late_four_rd_busy``,
       ``silent_late_four_mix_busy``, ``silent_late_seven_wr_busy``,
       ``silent_late_seven_rd_busy`` (two seeds), ``silent_fill_four_rd_busy``
       and ``silent_fill_four_mix_busy``: hosts that stop giving credits
       after taking contexts and entries as open hosts (the read fill case
       fails, known issue). ``ctx_held``: one host that stops giving
       response credits fills its ready list and completion queue and then
       takes nothing more. ``ctx_cap_max`` and ``ctx_cap_all``: ``CTX_CAP``
       above its reset value with every response checked and the share
       measured after each drain. ``test-sched`` "withhold", "withhold4",
       "caps", "share", "keep-writes", "keep-reads", "pending",
       "closed-reads", "closed-writes", "owed-closed" and "owed-open",
       ``test-subch`` "no_grant", and the firewall run of
       ``test-host`` for the reserved-entry gate. ``test-retpath`` fills one
       host's ready list and completion queue to 60 and 28.
   * - DR-5
     - With R held behind the corrector, each corrected line costs its
       full latency, a port reset misses its budget and one dead device
       drops every host to 12% of line rate.
     - high
     - Every line is written into its slot on arrival and released in R
       order by a pointer. The corrector accepts a line every 4 cycles and
       writes its result into the slot. A read whose corrections all lie on
       the failed device's group starts no demand scrub.
     - ``test-retpath`` ``rdbuf`` (release order). ``test-corr`` "saturated"
       (accept rate) and the latency of the phases at one line every 4
       cycles. ``test-top`` ``throughput_dead`` (one dead device in one
       rank of every subchannel), ``corr_latency``, and ``prst_corrector``
       (a port reset once 200 of the host's reads to lines that need
       correction are outstanding, of which the port holds 198 at the
       reset). ``test-top`` ``dev_fail``, in which the model rejects a scrub
       read with no demand record due.
   * - DR-6
     - A request times out in the ingress FIFO, its tag is reused, and the
       old request later binds the tag and answers the new one.
     - high
     - Each tag's generation steps at a timeout and travels with the
       request, its entry, its contexts and its completion. A stale request
       is dropped before allocation, and a bind or response of an old
       generation is ignored.
     - ``test-host`` ``host_port`` task ``directed_reuse``: reads, writes and
       partial writes time out in the ingress FIFO and their tags are reused
       at once. ``test-top`` ``timeout``, and ``prst_pulse``, ``prst_reg``
       and ``prst_corrector``, which reuse every tag outstanding at a port
       reset at once.
   * - DR-7
     - A port reset during an RMW either merges uncorrected bytes or strands
       the line lock.
     - high
     - An RMW that has issued its read always runs through the corrector,
       the merge and its write-back to the B, whatever the state of its
       port. Only plain reads of a retiring port skip the corrector, and
       they are released poisoned.
     - ``test-top`` ``prst_rmw_abort``, ``prst_rmw_drain`` and
       ``prst_rmw_fatal``: partial writes on lines with a correctable error,
       read and merged again after the reset so that a stranded lock hangs.
       ``test-top`` ``prst_rmw_degraded``: the same three resets in turn
       with partial writes in flight on a rank with a marked, garbled device,
       half the lines with a stored error on a second device. The lines are
       read and merged again by the port and, in the default build, by
       another host after the extent is handed over. ``test-top``
       ``random_all`` mixes port resets, fatal errors and partial writes with
       a device marked under traffic.
   * - DR-8
     - A write reads its permission, stalls, and lands after the extent has
       been released and given to another host.
     - high
     - A revoke clears the permission held by requests between the
       permission read and allocation.
     - ``test-host`` ``firewall`` task ``directed_revoke`` and ``pool_map``
       task ``directed``. ``test-top`` ``ext_stall_dr8`` and
       ``ext_release_inflight``. ``make model`` ``hf_extent.m``.
   * - DR-9
     - A release snapshot of every live entry is held up by an unrelated
       host that takes no responses.
     - medium
     - The snapshot covers only hosts with permission, and an entry leaves
       it when its memory access completes. A release that does not drain
       in the programmed time reports the holding hosts and leaves the
       extent closed.
     - ``test-tracker`` ``snap``. ``test-host`` ``pool_map`` task
       ``directed`` (release with an unrelated host's entries live, release
       timing out and retried). ``test-top`` ``ext_withhold_dr9``: a
       release while host 2 withholds, then host 2's own extent timing out
       and staying closed. ``test-top`` ``ext_timeout_closed``.
       ``make model`` ``hf_extent.m``.
   * - DR-10
     - A sparing write-back error moves the watermark over a line still
       stored degraded.
     - medium
     - The watermark moves only on OKAY, see R2-3. An error response
       raises ``SPARE_ERR`` and the line is issued again, until the retry
       limit stops the pass.
     - ``test-sparing`` "random" and "error storm": error responses on up
       to 30% of write-backs, every line below the watermark checked as
       stored spared. ``test-top`` ``spare_bresp``: one SLVERR write-back
       under reordered B responses, the line written again and
       ``SPARE_ERR`` logged.
   * - DR-11
     - In drain mode a low-weight host's reads wait behind the corrector
       and the reset misses 2,048 cycles.
     - medium
     - Drain mode issues queued writes and removes queued reads.
     - ``test-top`` ``prst_target_low``, with ``prst_target_abort`` and
       ``prst_target_drain`` for the two modes. ``test-sched`` "retire".
   * - DR-12
     - The two-host, two-subchannel layout build is far above one flat run.
     - high
     - ``make synth`` reports the cells of every unit at full size and at
       two hosts and two subchannels before the layout flow is chosen.
     - ``make synth``, then ``make pnr`` (see Synthesis and layout).
   * - DR-13
     - Write buffer bank conflicts cost throughput.
     - medium
     - Counted in the throughput budget. The banks are shared round robin
       between subchannels, so every read of the write buffer is granted
       within a bounded wait.
     - ``test-top`` ``throughput``. ``test-tracker`` ``bank`` (grant rate,
       and every grant wait checked against twice the subchannel count).
   * - R2-1
     - A host that takes no responses keeps its finished write contexts
       in line matching. Another host's reads park on them by false or
       real matches and its pipeline stalls for good.
     - high
     - A write context leaves matching at its B and a plain read context
       when its data is in the slot. The context stays allocated until its
       response leaves.
     - ``test-sched`` "withhold". ``test-top`` ``withhold`` and
       ``ext_reassign_r21``, in which host 1 reads and writes host 0's
       former lines after a release while host 0 withholds. ``make model``
       ``hf_pipeline.m``.
   * - R2-2
     - A one-bit generation wraps after two timeouts, and a stale read in
       the ingress FIFO binds the tag and answers the newest request.
     - high
     - Five-bit generations, and the tag's bound entry is invalidated at
       each acceptance.
     - ``test-host`` ``host_port`` task ``directed_reuse`` with one, two and
       three timeouts of a tag before the stale request allocates, and with
       32 and 33 timeouts, after which the new request has the generation of
       an earlier one whose answer is held back until the new request waits
       in the queue or is bound.
   * - R2-3
     - One sparing watermark with write-backs completing out of order gives
       some line the wrong layout.
     - high
     - The watermark advances only over a contiguous run of lines with OKAY
       responses. A line that completes early is read spared by its window
       bit and keeps its lock until that bit is visible (R3-1).
     - ``test-sparing``: completions in any order with error responses, each
       unlocked line checked to read in its stored layout and each OKAY
       unlock checked against the watermark. ``test-top`` ``spare_bresp``:
       ``SPARE_MARK`` polled under reordered B responses and checked never
       to pass a line before its OKAY write-back. ``make formal-layout``.
   * - R2-4
     - A port reset ends before its old transactions drain, or never ends
       when started from the register.
     - high
     - Either request is latched. The port leaves reset only when the input
       is low, the register request is clear and the last old entry is
       freed.
     - ``test-top`` ``prst_pulse`` (a 20-cycle pulse) and ``prst_reg``
       (register request), each under traffic and followed by reuse of
       every old tag. ``test-host`` ``host_port`` cases "pulse of 20
       cycles, abort" and "register held 600 cycles, drain".
   * - R2-5
     - The Chien search covers 10 positions a cycle, so the corrector takes
       a line only every 8 cycles and one dead device overloads a
       subchannel.
     - high
     - The Chien search and Forney evaluation cover 20 positions a cycle,
       so the 80 positions of a line take 4 cycles, and four
       Berlekamp-Massey units take lines in turn. The corrector accepts one
       line every 4 cycles.
     - ``test-corr`` "saturated" (accept rate), and "device" and "degraded"
       at one line every 4 cycles with the 48-cycle latency limit checked
       on every line. ``test-top`` ``throughput_dead``.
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
       ``make formal-layout``. ``test-top`` ``spare_stop``, in which line 45
       and, after a restart, line 57 fail every write-back in the middle of
       a full window. The window lines lie in one extent, which has one
       writer or read-only sharers, so the hosts take turns. Host 0 owns the
       extent and writes, merges and reads lines 40 to 55 while the first
       window fills, every other host then owns it in turn and writes,
       merges and reads lines 40 to 67 on the stopped rank, and all eight
       hosts read lines 45 to 67 through a share while the second window
       fills. Each window must be seen
       stalled at its failing line with every other line published before
       the stop. ``spare_stop_open``.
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
     - ``test-sparing`` "stop with a full window", "stop among random
       errors" and "random stop": late OKAY completions required, the stop event checked
       to find no open sequence and no lock. ``test-top`` ``spare_stop`` and
       ``spare_stop_open``, which holds write-backs open at the stop and
       answers them late.
   * - R3-4
     - A restart that issues the published lines again, or starts beyond
       them, lets the watermark overtake the engine or reuses a slot while
       its old sequence is open.
     - high
     - A restart resumes at the watermark. Published window lines enter as
       completed lines with no lock or context and are not issued again,
       the other window lines are issued again, then the lines after the
       window.
     - ``test-sparing`` "restart over published lines" and "restart after a
       random stop": no request for a stored spared line, issue count
       checked. ``test-top`` ``spare_restart_slow``.
   * - R3-5
     - Software cannot tell which lines above the watermark are spared, so
       it cannot read a stopped rank's layout or lower ``SPARE_LIMIT``
       safely before a restart.
     - medium
     - ``RANK_STATE[23:16]`` shows the window bits beside ``SPARE_MARK``,
       stable while the rank is not running, and the interface
       specification gives the layout rule with the window, published
       lines above a lowered limit included.
     - ``test-sparing`` "restart after lowering the limit": the watermark
       ends at the limit plus one and the bits above it stay set and
       stable. ``test-regs`` ``test_status`` for the field. ``test-top``
       ``spare_stop`` and ``spare_restart_slow`` read the field, and
       ``spare_stop`` reads the whole range back against the model.
   * - R4-1
     - A due tag is visited by the sweep in the first cycle ``t`` of a
       register port reset (one tick of one cycle). If its timeout push won
       over the clear, the tag would stay pending after the reset, so an old
       request would be answered later or a legal reuse would be taken as a
       protocol error. A local response chosen in ``t`` would appear in
       ``t + 1``.
     - medium
     - None in the RTL. The clear is the last assignment of the table's
       update, and the quiet term, which holds from ``t``, stops the
       acceptance, error push, delivery, sweep and local send. The
       microarchitecture now states both and sets the clear against every
       update of its cycle, and the interface says that a request due in
       ``t`` is not answered.
     - ``test-host`` ``hazard_reset_timeout``: the visit of a due tag lined up
       with the first cycle of a register reset, no response for the tag, no
       fatal, and the tag reused after the reset with the next generation.
       Assertions ``a_clear_free``, ``a_gen_step`` and ``a_no_rsp_retire``.
       ``make formal-tags``.
   * - R4-2
     - The rule for a tag answered in the cycle of its check named the
       response payload but not its valid.
     - low
     - None in the RTL, which compares the tag only while the response is
       valid. The rule now names both.
     - ``test-host`` ``hazard_reuse`` (reuse one cycle early and in the
       response cycle), assertion ``a_stage_answered``. ``test-top``
       ``tag_reuse_edge``.
   * - R4-3
     - The interface said a request is stamped when it is accepted, but the
       stamp is taken in the arrival cycle of its beat.
     - low
     - None in the RTL. The interface gives the arrival cycle and the
       earliest timeout as (ticks - 1) x prescale + 1 cycles after the
       beat. The latest bound is unchanged.
     - ``test-host`` ``directed_sweep`` and ``directed_long_timeout``, which
       time each timeout against the sweep order. ``test-top``
       ``timeout_race``.
   * - R4-4
     - The host slice paragraph put the credit check in the cycle after the
       beat, against the input stage text.
     - low
     - None in the RTL, which checks the credit on arrival. The paragraph
       now says so.
     - ``test-host`` ``directed_fatal`` (a beat without a credit).
       ``test-top`` ``proto_late_fatal``.
   * - R4-5
     - The configuration table gave ``ErrRspDepth`` as the error responses
       a port can hold, but the input stage holds one more.
     - low
     - None in the RTL. The table now counts the staged one apart.
     - ``test-host`` ``directed_withheld`` (error responses held while the
       host withholds its response credits). ``test-top``
       ``bind_err_race``.
   * - R4-6
     - The stamp reasoning left out beats behind a bad beat, beats during
       fatal and beats from ``t + 1``, each of which could overwrite the
       stamp of an outstanding tag.
     - low
     - None in the RTL. A quiet cycle writes no stamp, which covers the
       fatal state and the reset. Every other beat that is not accepted is
       bad or finds its check cycle quiet, and no visit judges its stamp
       before the reset clears the table. The text now gives this reason.
     - ``test-host`` ``hazard_reset_beat`` and ``directed_fatal``.
       ``test-top`` ``proto_late_fatal`` and ``prst_edge``.
   * - R4-7
     - A protocol error that raises fatal exactly in ``t`` (a bad beat in
       ``t - 2``, a credit overflow in ``t - 1``) was not said to be
       cleared by that reset.
     - medium
     - None in the RTL, where the reset request clears the next fatal
       state. The interface now says fatal is then high for the one cycle
       ``t``, and the status bit follows it.
     - ``test-top`` ``prst_timing`` (reset from the fatal state) and
       ``fatal_tag``. ``test-host`` ``directed_fatal`` and
       ``directed_port_reset``.
   * - R4-8
     - The quiet term named the reset request without saying whether the
       raw reset input counts, which decides whether a beat in ``t - 2`` is
       an old request.
     - low
     - None in the RTL, which uses the registered input. Both documents
       now say that a beat in ``t - 2`` is checked in ``t - 1`` as usual.
     - ``test-host`` ``hazard_reset_beat`` by input and by register.
       ``test-top`` ``prst_edge``.
   * - R4-9
     - The timeout rules did not say that a request near its deadline gets
       its own response or a timeout, exactly one of them, although the
       deciding cycles are not visible at the ports.
     - medium
     - None in the RTL, where the timeout wins in its visit and a delivered
       tag is no longer busy. The interface now states the rule.
     - ``test-host`` ``hazard_timeout`` (switch response 2, 1 and 0 cycles
       before the visit). ``test-top`` ``timeout_race``. ``make
       formal-tags``.
   * - R4-10
     - The same-cycle list had no pair for a bind and a timeout of one tag.
     - low
     - None in the RTL, where the timeout overrides the bind. The list now
       says that the tag stays unbound and pending and its switch response
       is dropped.
     - ``test-host`` ``host_port`` random traffic with late binds,
       assertions ``a_bound_live`` and ``a_bind_fresh``. ``test-top``
       ``bind_err_race``.

   * - E-1
     - Decryption in series after the check at one round a stage puts an
       unloaded clean keyed read near 29 cycles and a corrected keyed read
       over 68.
     - high
     - Decryption starts at R capture beside the check, and the corrector's
       output has its own decryption pipeline. The pipelines now take seven
       stages (two of one round, five of one and a half), because two rounds
       a stage missed the clock.
     - Stage synthesis ran (``make synth``). The keyed latency tests are not
       written yet, because the units are not connected. From the unit
       latencies a clean keyed read would take about 26 cycles against 24.
   * - E-2
     - A keyed read waiting behind the corrector is decrypted after its
       extent's release completes, under a key that software has meanwhile
       erased or reloaded.
     - high
     - Each key store counts the keyed commands in flight per key ID, and a
       key command changes no copy until every count of its key ID is zero.
     - ``make formal-keys`` proves the rule on two key stores and the key
       manager, and ``test-keys`` checks it in simulation. The top-level
       test of a release followed by an erase and reload is not written yet.
   * - E-3
     - The decryptor's output and an arriving key ID 0 line want the one
       slot write port in the same cycle.
     - medium
     - The decryptor's output has the write port first, then the corrector's
       results, then an arrival queue.
     - ``test-xts-dec`` runs the corrector path at one line every 4 cycles
       beside the main path at one line a cycle. The slot write port order
       and the mixed test with a dead device come with the integration and
       are not run yet.
   * - E-4
     - A line written under key ID 0 is read as plaintext by the next owner
       of its extent under key ID 0.
     - medium
     - The claim is corrected in ``doc/interface.rst`` (Memory contents).
     - ``test-aes-model`` checks the model's rule for re-adds under another
       key ID and under key ID 0. The top-level test is not written yet.

One proposed fix was not taken. A reviewer suggested solving a failed
device's eight erasures with a constant map per device in the check stage.
The corrector takes a line every 4 cycles and the return path never holds R,
so one dead device in one rank of four is absorbed at full load, and the
spared layout restores the fast path. The erasure work therefore stays in
the corrector.
