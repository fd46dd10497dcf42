Microarchitecture
=================

Hoarfrost-PMC is built from per-host slices, per-subchannel slices and a few
shared units. A request passes the host port, the address decoder and the
firewall stage of its host slice, allocates a tracker entry and enters the
host queue of its subchannel. The subchannel scheduler issues it to AXI. Read
data passes the fast check into the read return buffer, and responses reach
their host through the response switch.

.. code-block:: text

   host h (x8)                                                      subchannel s (x8)
   req -> hf_host_port -> hf_addr_decode -> hf_firewall -> queue[h] in hf_sched s -> AR, AW+W
                                                 |                      |
                                            hf_tracker (entries, write buffer)
   rsp <- hf_host_port <- hf_rsp_switch <- hf_rdbuf s <- hf_ecc_check <------------- R
                                                      <----------------------------- B
                                            hf_rmw s -> write-back -> hf_sched s

Every unit uses the active-low asynchronous reset ``rst_ni`` and the single
clock ``clk_i``. All configuration sizes come from ``hf_pkg::hf_cfg_t``.
Programmable settings reach the units as ``hf_pkg::hf_rt_cfg_t``, which the
register block ``hf_regs`` drives from its active copies.

Handshakes
----------

A valid and ready pair transfers when both are high in one cycle. Valid never
waits for ready, and the payload stays stable while valid is high and ready is
low. Pulse interfaces (``*_valid`` without ``*_ready``) carry one item in each
cycle in which valid is high and cannot be refused.

Host slice
----------

The host port registers each request beat with its credit check, and in the
next cycle it checks the opcode, mask and tag, marks the tag busy with the
tag's current generation and pushes the request into the 16-entry ingress
FIFO. Its output is an ``hf_pipe_t`` with the tag, generation, address, mask,
poison and data.

The tag table is a module of its own, ``hf_host_tags``, inside the host port.
It holds for each of the 256 tags the busy, pending, bound and write flags,
the generation, the bound tracker entry and the flag of a timed-out tag that
waits for its response, and it picks the lowest waiting tag for the timeout
output. It takes no parameters, because the tag count and the generation and
entry widths are package constants, so one layout of it serves every build.
Each lookup has its tag input and its result outputs, and the update that
follows it names the same tag. Every lookup is combinational and every
update takes effect at the next edge. The port drives every tag input from a
flop (see Input stages), so that the table can be placed as a hard macro.

================ ==================== ================================================ ==================
Lookup           Tag                  Result                                           Update
================ ==================== ================================================ ==================
``req``          request              busy, generation                                 ``accept_i``: busy,
                                                                                       write flag
``chk``          firewall stale check busy and not pending, generation
``bind``         bind                 busy, not pending and same generation            bound to the entry
``err``          error response       busy, not pending, unbound and same generation,  ``err_push_i``:
                                      write flag                                       pending
``sw``           switch response      busy, not pending, bound, same generation and    ``sw_deliver_i``:
                                      entry                                            free
``sweep``        swept tag            busy and not pending                             ``timeout_push_i``:
                                                                                       timed out
``timeout_pick`` lowest waiting tag   valid, tag, write flag                           ``timeout_load_i``:
                                                                                       no longer waiting
================ ==================== ================================================ ==================

A timed-out tag is pending and waiting, unbound, and its generation steps. A
tag is freed when its local response is sent or dropped (``local_pop_i`` and
``timeout_pop_i`` with the tag of the queue head), and ``clear_i``, the start
of a port reset, frees every tag, empties the wait set and steps every
generation.

Input stages
~~~~~~~~~~~~

The request beat, the bind, the error response and the switch response each
pass one register stage in the port before their tag is looked up. The
lookup and the update it decides are made in the same cycle, from the staged
copy. Every update of the cycle before is therefore already in the table, and
none of the four needs a forwarding path. Only the updates of one cycle are
ordered among themselves.

================== ========================================== ==========================================
Input              Stage                                      Next cycle
================== ========================================== ==========================================
Request beat       Valid (low in a quiet cycle), the fields   Check opcode, mask, credit and tag. Accept
                   and the credit check                       into the ingress FIFO and mark the tag busy.
Bind               Valid, tag, generation and entry           Bind the entry if the tag is busy, not
                                                              pending and of the same generation.
Error response     One entry with ``err_ready_o``             Push into the local queue or drop.
Switch response    Valid and the response                     Deliver or drop.
================== ========================================== ==========================================

The credit check of a beat is made when it arrives. A beat in cycle ``c``
needs a credit beyond the one that the staged beat will take, so it has no
credit when ``host_credit_q`` is at most the staged valid. The credit is
taken from ``host_credit_q`` at acceptance. A cycle is quiet while the port
retires (``fatal_o`` high or a port reset active) and from the first cycle
``t`` of a reset request, in which the input counts from its registered
copy. In a quiet cycle the port stages no beat and discards the staged beat
without a check, so a beat in ``t - 1`` is never accepted, and a protocol
error of a beat in cycle ``c`` raises ``fatal_o`` from ``c + 2``.

A tag is freed in the table one cycle before its response appears at
``rsp_valid_o``, so the staged beat finds it free one cycle early. The port
therefore also treats the staged tag as busy when ``rsp_valid_o`` is high and
``rsp_o.tag`` equals it in the cycle of the check, because that beat was given
while the tag was still outstanding. A beat in the cycle in which the response
appears finds the table free and no such response, and it is accepted.

The timeout stamp is written from the raw beat in every arrival cycle that
is not quiet, so a request is stamped with the tick count of the cycle in
which its beat arrives. A beat that is not accepted can therefore overwrite
the stamp of an outstanding tag, but that stamp is never judged. Such a beat
either has a protocol error, or finds its check cycle quiet (the beat in
``t - 1``, and the beat in the cycle before ``fatal_o`` rises). In the second
case the sweep judges nothing from the check cycle on. In the first the port
is quiet from the cycle after the check, and the visit in the check cycle
that could read the new stamp is skipped, because the stamp was written in
the cycle of its read. A quiet port judges no tag until a port reset clears
the table, and a tag is stamped again before it is busy again.

The containment count takes each bind at the input, because the pipeline
shows idle from the cycle after the bind. The staged error response leaves
when the local queue has room or the port retires, whether it is pushed or
dropped, and ``err_ready_o`` is high while the stage is empty or leaves.
A bind of the same tag in the same cycle wins over the error, and so does a
timeout of the tag.

The switch response is looked up in the cycle after it arrives, because the
table's switch port looks a tag up and frees it on one tag input. A lookup in
the arrival cycle with the delivery in the next would need two tags on that
input whenever responses come back to back. The response is delivered when
it matches, the port is not quiet and the sweep does not time its tag out in
the same cycle. The timeout wins, so the timeout push does not depend on the
switch lookup. A delivered response appears at ``rsp_valid_o`` two cycles
after it reaches the port. The match stays counted in ``commit_q`` until the
response leaves the stage, so its credit is never offered to another match,
and local responses wait while a switch response is staged. The
containment count takes the response in the cycle after it arrives, as for
an unstaged port. The response carries its own payload, and its tracker entry
was freed when its memory access completed.

No update of an earlier cycle can leave a staged input with a stale answer,
because its lookup is made after the update. The updates of one cycle meet
as follows:

* An acceptance needs a free tag, which no bind, error or switch response
  can match in that cycle, and it leaves the tag unbound.
* An error response needs an unbound tag, so a bind of the tag in the cycle
  before makes it stale, and a bind of the tag in the same cycle drops it.
* An error push needs an unbound tag and a send needs a pending one, so
  neither meets the delivery of a switch response, which needs a bound tag
  that is not pending.
* A timeout of the tag drops an error or a switch response of that cycle.
  It also wins over a bind of the tag in that cycle, so the tag stays
  unbound and pending, the entry's switch response is dropped when it comes
  back.
* A clear wins over every other update of its cycle, because it is the last
  assignment of the table's update. Its cycle ``t`` is quiet, which drops
  every staged input, and the sweep and the local send stop on the same
  quiet term. No acceptance, error push, delivery, timeout push or local
  send is made in ``t``, so no response appears in ``t + 1``, and only a
  bind, a timeout load and the drops of a fatal port can meet the clear.
* A switch response must not arrive in the cycle of its own bind, because
  its lookup would not yet see the entry. The tracker cannot answer that
  early, and an assertion checks it.

The address decoder takes one stage. It compares the eight windows in
parallel, lets the lowest-numbered hit win and fills ``dec_err``, ``subch``
and ``line``.

The firewall takes two stages. The first reads the host's permission copy at
word ``{subch, line[31:26]}`` and registers the result together with the
tag's generation looked up through ``chk_tag_o``. The second is the
allocation stage, which makes one of these decisions for the request at its
head:

========================= ==================================================
Case                      Action
========================= ==================================================
stale tag                 The request is dropped without any response.
decode miss               Error response ``HF_ST_DECODE_ERR``.
permission missing        Error response ``HF_ST_PERM_ERR``, violation record.
allowed                   Take the offered tracker entry, write the data and
                          mask into it, bind the entry to the tag and push the
                          descriptor into ``queue[subch]``.
========================= ==================================================

A read needs read permission (``HF_PERM_RO`` or ``HF_PERM_RW``). A write needs
``HF_PERM_RW``. An allowed request waits until the tracker offers an entry and
the target queue is ready, which stalls only this host. An error response
waits until the host port accepts it.

The host port applies a bind only when the tag is still busy with the same
generation. A bind that arrives after a timeout is ignored, and the late
response is discarded when it comes back.

A pool-map revoke clears the permission held by any request of the revoked
extent in either firewall stage, and the permission copy forwards a write to
a read of the same word in the same cycle.

Timeout sweep
~~~~~~~~~~~~~

The host port finds timed-out requests with a sweep that reads one tag's
arrival stamp per cycle. Cycles are counted here from the first cycle in
which ``rst_ni`` is high (cycle 0). A port reset moves neither the sweep nor
the tick count, and only ``rst_ni`` restarts them.

* The tick count in cycle ``n`` is ``floor(n / P) mod 65536`` while
  ``timeout_prescale`` has held the value ``P`` since reset. A request whose
  beat arrives in cycle ``a`` is stamped with the tick count of cycle ``a``.
* In cycle ``n`` (``n >= 1``) the sweep judges tag ``(n - 1) mod 256`` against
  the stamp that it read in cycle ``n - 1``. A tag whose beat arrived in cycle
  ``n - 1`` is skipped at that visit, because its stamp was written too late
  for the read.
* The tag is due when it is busy, has no timeout pending, the cycle is not
  quiet, ``timeout_ticks`` is not zero, and the tick count minus the stamp,
  modulo 65536, is at least ``timeout_ticks``. The timeout wins over a
  switch response of the tag staged in the same cycle, which is dropped.
* A due tag is marked pending at the end of its visit and staged for the
  output in the next cycle, lowest waiting tag first. In the cycle after that
  it is sent when the cycle is not quiet, no error response waits, no switch
  response is staged and the port holds an uncommitted response credit, so
  ``rsp_valid_o`` carries it three cycles after the visit. Otherwise it waits
  for such a cycle.

Tracker
-------

The tracker holds ``TrkEntries`` entries in ``TrkBanks`` banks. In cycle
``c`` the registered offer to host ``h`` comes from bank ``(h + c) mod
TrkBanks``, so no two hosts write one bank of the write buffer in the same
cycle. A host may take its offer in the cycle it is shown. The offer already
respects the reservation rules: a host below ``TrkReserved`` entries always
gets an offer when its bank has a free entry, a host at ``TrkHostMax`` never
does, and other hosts draw on the shared remainder.

An entry is freed when its memory access is complete, on the done mark of its
subchannel (read data of a host read checked in the return buffer, or the B
of a full write or of a partial write's write-back), or when its descriptor is
removed unissued from the queue of a retiring host. The read of a partial
write marks nothing, because the merge still reads the entry's data. Each
subchannel gives two done marks and one removal a cycle, each with its entry
and host. The tracker registers them before they free the entry, so an entry
can be taken again from the third cycle after its done mark, and every host's
count takes up to three frees per subchannel in one cycle. Finished work that
waits for its host's response credits therefore holds no entry. The response
still carries the entry number, which the tag table compares with the tag's
binding, and ``hf_subch`` checks in simulation that every entry it receives
ends exactly once. Because an entry can be taken again while an old response
of it is still out, the tag table's entry check no longer guards against a
stale response once a tag's 5-bit generation has wrapped. That needs 32
timeouts of one tag while one old response still waits.

The firewall of each host, which takes the offers, counts the host's
requests that took an entry and whose response has not yet come back to the
port (takes in, ``rsp_back_o`` of the host port out). Below ``TrkReserved``
it may always take an offer. Beyond them it takes one only while the host port
was open in the cycle before (``sw_open_o``, see Subchannel scheduler), so a
host that gives no response credits has at most its reserved number of
requests in the block while the others wait in its own ingress queue.
``a_closed_reserved`` checks this.
A request of a closed host can wait in the second firewall stage until its
tag times out. It is still taken afterwards, as a request that timed out
after the stale check, and it keeps its place among the host's requests.

Each subchannel reads the write buffer through one port with two sources,
the scheduler (source 0) and the merge unit (source 1). The grant is
combinational in the request cycle, source 1 wins within a subchannel, and
the banks are shared round robin between subchannels. Read data returns two
cycles after the grant with ``rd_valid_o`` and the source, in grant order.

Pool map and extent manager
---------------------------

``hf_pool_map`` sweeps the 512 permission words once after reset and writes
the static partition into every host's copy, one word a cycle, with the
owner's slots read-write and every other slot none. ``ready_o`` rises after
the last word, and the host ports grant no credit before it.

In the default build ``hf_ext_mgr`` sits inside the pool map. It keeps the
authoritative table of 8,192 entries (state, owner, share mask) in a one-port
RAM of 512 words of 16 entries, loaded by the same sweep. A command moves
through these states:

============ =============================================================
State        Action
============ =============================================================
``IDLE``     Take a command and read its table word. A command that
             arrives in any other state, or during the sweep, is refused.
``CHECK``    Decide from the entry whether the command is allowed and form
             the new entry and the per-host permission. A refused command
             returns to ``IDLE`` with an error event.
``APPLY``    Write the table word, and write the slot of every host's copy
             through the copy's write port. A release raises ``revoke``
             with the extent in the same cycle.
``SNAP``     Start the tracker snapshot for the hosts that had permission.
``DRAIN``    Wait for the snapshot to empty, then write the entry free and
             log the done event, or stop at ``RELEASE_TIMEOUT`` and log the
             holders. The entry stays releasing after a timeout and keeps
             its owner or share mask, and a later release snapshots the
             hosts they name.
============ =============================================================

The copy write and ``revoke`` leave from flops, because they fan out to the
eight host slices. The firewall clears the permission of a request of the
revoked extent in the read cycle, in stage 1 and in stage 2, and stage 2
does not allocate in the revoke cycle, so no request of the extent takes an
entry after the revoke. Every entry taken earlier is live in the ``SNAP``
cycle and enters the snapshot.

``hf_trk_snap`` keeps the snapshot as a bit per tracker entry. An entry
leaves it on the done mark of the return buffer (read data written into its
slot, or B of a write or of an RMW write-back) or when it is freed. The
snapshot only shrinks until the next start. The empty flag and the holder
mask (the hosts that still own snapshot entries) are registered, so the
manager reads them from the cycle after ``SNAP``. A release therefore frees
its extent at the earliest two cycles after the revoke.

Events are one-cycle pulses toward the error manager. A refusal that meets a
completion event is held one cycle. The firewall of each host slice sends a
``hf_viol_t`` record with the line and the access kind for every
``HF_ST_PERM_ERR`` it answers.

The minimal build leaves ``hf_ext_mgr`` and its table out through a
generate. The copies are loaded by the sweep as in the default build, and
the command port is tied off inside the pool map.

Subchannel scheduler
--------------------

The scheduler holds eight host queues of ``HostQDepth`` descriptors.
``q_ready_o`` is registered and allows a push in the same cycle. Commands are
chosen in two stages: arbitration picks a queue head by weighted round robin
over QoS classes, and the check stage compares the winner with every
context that still takes part in line matching and with the command issued
in the previous cycle. A read conflicts with a matching write-class context.
A write-class command conflicts with any matching context. A conflicting
head is parked on the context it matched and leaves arbitration until that
context stops matching. A parked write-class head also enters the pending
list of ``PendingDepth`` entries, and a read head that matches the pending
list waits as well.

A read takes a read context, which is also its return buffer slot and its
ARID. A full write takes a write context, whose number is its AWID, and reads
its data from the write buffer. A partial write is a read-modify-write: it
takes a read context and a write context together, issues the read, and the
write context holds the line from then until the B of the write-back. Merged
write-backs from ``hf_rmw`` have priority over host queues.

Context lifetime follows two flags. The busy flag holds the context from
issue until ``*ctx_free``: for a read until its response has been read from
its slot or the merge unit has taken the old line, for a host write or a
merge write-back until its B, and for a sparing write-back until the engine
unlocks its line. The match flag takes part in the line-order check from issue
until ``*ctx_unmatch``: for a plain read when its data is written into its
slot, for a write when its B arrives. A host that takes no responses therefore
keeps only its read contexts busy and never holds a line.

Host writes are freed at B, and tracker entries when the memory access is
complete, although the Hoarfrost-PMC architecture (Return path and responses)
frees both when the response leaves the host port. With that rule a host that
stopped giving response credits after taking contexts and entries as an open
host kept them for good, and four such hosts slowed the other hosts' writes by
up to 46%. The completion carries its tag, generation and entry instead, and
waits in its host's completion queue.

A host may hold at most ``rd_ctx_cap`` read contexts and ``wr_ctx_cap`` write
contexts of one subchannel. A cap is compared at the width of its field or of
the count, whichever is wider, because a table of fewer than 64 read or 32
write contexts has a count narrower than the field and a cap above the host
part must still act as the host part. Host traffic, partial writes included,
may use all but ``RdCtxRsv`` read and ``WrCtxRsv`` write contexts, which are
kept for scrub and sparing sequences. The kept contexts are the top ones of each
table. ``hf_sched_ctx`` searches the host part and the kept part of each
table with separate find-first-set trees and allocates from the part that
matches the issued command, so a verifier at the port can tell a background
sequence from host traffic by its ID.

Every host keeps (L + N) / (2N) contexts of each table, rounded down, where L
is the host part and N is ``NumHosts`` (``hf_rd_ctx_host_keep`` and
``hf_wr_ctx_host_keep`` in ``hf_pkg``). That is 8 read and 4 write contexts in
the shipped builds and 30 and 14 in the two-host layout build. A host can take
its kept contexts whatever the others hold. Beyond them a host takes a context
only while it is open and while more are free than the other hosts can still
claim to reach their kept number. The free contexts therefore always cover
every host's unclaimed kept contexts, and ``a_rd_kept`` and ``a_wr_kept`` check
that. Each host also has a most (``hf_rd_ctx_host_max`` and
``hf_wr_ctx_host_max``: half of the host part, rounded up, but no more than the
host part less the other hosts' kept contexts and no fewer than its own, so 60
read and 28 write contexts in the shipped builds). Beyond its kept contexts a
host takes a read context only while it holds fewer than its read most. Every
write allocation of a host, kept ones included, needs the host to be owed
fewer writes than its write most (``wr_owed_q``, counted from allocation
until the completion has left the completion queue), because the owed count
bounds the host's completion queue. A host whose completions wait therefore
stops its own writes and holds no write context.

The open flag is the host port's ``sw_open_o``: the port holds a response
credit that no switch match has taken and no error or timeout response waits,
or the port retires. ``hf_subch`` passes the flags of all hosts
(``host_open_i``) to ``hf_sched_ctx``, which registers them, so the flag of
cycle ``c`` acts on the share flags computed in ``c + 1`` and on the
allocations of ``c + 2``. A host that gives no response credits is closed, so
it takes no context beyond its kept ones, however many such hosts there are,
and ``a_rd_closed`` and ``a_wr_closed`` check that the share refuses it beyond
them. Its finished reads keep their read contexts until their responses leave,
and the reads it had in flight when it closed therefore stay with it. The
firewall holds such a host to its reserved number of requests in the block in
the same way (see Tracker).

The check is evaluated for each outcome of the cycle's allocation from the
counts after the pending free, like the caps, and the late allocation selects
one. Frees are registered before they reach the counts, so a context released
by ``*ctx_free`` in one cycle counts as free in the caps, the share and the
pool from the second cycle after it, when it can be allocated again. A
completion that leaves is registered the same way before it lowers the owed
count. The return buffer sizes its per-host ready lists to the read most and
its completion queues to the write most, so they never fill. The share counts as a cap for
the pending list. Because the share turns with the other hosts' contexts, and
a lower cap can be committed, a head gives up its pending place as soon as
its host's limits keep it back, and it enters again when it next parks within
them. Reads of other hosts to its line then no longer wait on a host that
takes no responses.

The line layout is chosen at issue from ``rank_i[line[31:30]]``:

=========================================== ================================
Rank state                                  Layout
=========================================== ================================
not failed                                  ``HF_LAYOUT_NORMAL``
failed, and spared, or line below the       ``HF_LAYOUT_SPARED`` (dev)
watermark, or line in the window with its
bit set
failed otherwise                            ``HF_LAYOUT_DEGRADED`` (dev)
=========================================== ================================

One 31-bit subtraction of the watermark from the rank line gives both terms.
Its borrow says the line is below the watermark, and a difference under
``SpareInFlight`` puts it in the window. The window bit is picked by the low
bits of the line.

The issue path reads write data, runs ``hf_ecc_enc`` (two cycles) and places
the command into AW and W output queues. Issue needs a free output slot,
counted when the command is chosen, so AXI backpressure never stalls the
check stage. One command leaves the scheduler per cycle.

Background sequences
~~~~~~~~~~~~~~~~~~~~

The scrubber and the sparing engine reach each subchannel through its
background port, onto which the top level arbitrates them with sparing
first. A background request names a subchannel line and a kind. It runs as
a write-class sequence like a partial write: a read into a return buffer
slot, a decision in ``hf_rmw`` and a write-back under the line lock.

===================== === ===================================================
Signal                Dir Meaning
===================== === ===================================================
``bg_valid_i``        in  Request valid
``bg_i``              in  ``hf_bg_req_t``: ``HF_KIND_SCRUB`` or
                          ``HF_KIND_SPARE`` and the subchannel line
``bg_ready_o``        out Request taken when valid and ready. Registered,
                          low in reset, independent of ``bg_valid_i``
``bg_done_valid_o``   out One pulse for every taken request, in any order
``bg_done_o``         out ``hf_bg_done_t``: kind, line, write context,
                          ``written`` and ``err``
``bg_unlock_valid_i`` in  Release the lock of a sparing line, one per cycle,
                          never refused
``bg_unlock_wctx_i``  in  Write context to release, as given in
                          ``bg_done_o.wctx``
===================== === ===================================================

The scheduler holds one request at a time. The request takes a read and a
write context from those kept from host traffic (``RdCtxRsv`` and
``WrCtxRsv``) and is counted apart from every host, so at most eight
sequences are open, sparing lines that still hold their lock included. It
competes after merged write-backs and ahead of the host queues, and it is
checked like any write-class command. On a conflict it parks on the context
it matched and takes a pending place of its own beside the
``PendingDepth`` host places. Every host command to its line, read or
write, then waits behind it, so the contexts that held the line when it
parked can only leave. Once the last of them has left line matching the
request issues within 16 cycles, counted while AR space and the reserve
allow it (``a_bg_progress`` in ``hf_sched``). A request therefore waits at
most for the reads and writes that held its line when it parked, plus those
16 cycles. The verification guide (Subchannel) gives the times measured
under a read storm on the request's line.

The read uses the layout that the rank state gives for the line. A scrub
writes back in the same layout, and a sparing line is encoded in the spared
layout of the rank's failed device. ``hf_rmw`` decides the write-back from
the state of the line in its slot:

=================================== ================== ==================
Line after the read                 Scrub              Sparing
=================================== ================== ==================
Clean                               not written        written
Poison marking                      not written        written, poisoned
Corrected                           written            written
Corrected on the failed group only  not written        written
Uncorrectable or AXI read error     written, poisoned  written, poisoned
=================================== ================== ==================

A line that is not written releases its write context at once through the
return buffer's second unmatch port, and ``bg_done_o`` follows a cycle
later with ``written`` low. A written line reports ``bg_done_o`` two cycles
after its B, with ``err`` set for a BRESP other than OKAY. A scrub line
leaves line matching at its B. A sparing line keeps its lock after the B
until ``bg_unlock_valid_i`` names its write context, and it is released in
the next cycle. The sparing engine releases every line two cycles after its
completion, an errored line to issue it again and an OKAY line once its
window bit is set. The line of every write context is kept in a small
RAM in ``hf_rdbuf`` and read with B.

A scrub that meets a sparing line still locked after its B is not parked.
It ends at once with ``written`` low and ``wctx`` zero. Parked, it would
hold the scheduler's only background place while the sparing engine may
need it for a retry. The line has just been rewritten by sparing, so
nothing is lost.

Without the scrubber and the sparing engine (``ScrubEn`` and ``SparingEn``
both clear) the top level drives ``bg_valid_i`` and ``bg_unlock_valid_i``
low, and the scheduler ignores ``bg_valid_i``.

Return path
-----------

``hf_rdbuf`` looks up the slot record written at issue, runs ``hf_ecc_check``
and writes every line into its slot on arrival, with its state. Slots are
released strictly in R arrival order. A released host read joins its host's
ready list, and a released merge read goes to ``hf_rmw``. An AXI error
response gives ``HF_LINE_UNCORR``.

A line whose fast check gives ``HF_CHK_CORRECT`` is also handed to the
corrector in the cycle it is written, and its slot is marked waiting. The
order pointer stops at a waiting slot, so responses still leave in R arrival
order. The corrector's result is written into the slot as
``HF_LINE_CORRECTED`` or ``HF_LINE_UNCORR`` and clears the mark. The result
has priority on the slot write port. A checked line that finds the port taken,
or the corrector unable to accept, waits in a 4-entry arrival queue, and later
lines queue behind it to keep the order. ``r_ready_o`` is low while that
queue and the beats already inside the fast check (at most three) could fill
it. Clean and poisoned lines take no extra cycle when the queue is empty.
Which lines enter the corrector is decided by one expression
(``arrival_to_corr``).

``hf_rdbuf`` holds the fast check (``hf_ecc_check``) and the corrector
beside three submodules of its own:

* ``hf_rdbuf_slots`` takes R, passes each beat to the fast check and each line
  that needs it to the corrector, writes the slots and their state, and
  releases slots in arrival order.
* ``hf_rdbuf_wrec`` keeps the write records, takes B and frees the write
  contexts.
* ``hf_rdbuf_release`` holds the per-host ready, completion and removed-head
  queues, the grant and slot read stages, the response and the merge queue.

The slot RAM has its write port in ``hf_rdbuf_slots`` and its read port
driven by ``hf_rdbuf_release``, so the state of a slot is read beside its
word in the same cycle.

Every corrector result and every AXI read error leaves ``hf_subch`` as one
``hf_corr_rec_t`` on ``rec_valid_o``, registered after the slot write. The
error manager and the register block's line counters take them. The B path
reports the write error responses of host writes and merges on
``wr_err_valid_o`` with the host. For the testbench, ``hf_pmc_top`` also counts
the records per subchannel in simulation only (``corr_lines_q`` and
``uncorr_lines_q``).

B looks up the write record. A host write or merge write-back gives a
completion, queued per host, with ``HF_ST_MEM_ERR`` for a BRESP other than
OKAY.

``sw_req_o[h]`` is registered and is high when host ``h`` has a read response
or a completion that the buffer can serve in the next grant. A grant in cycle
``c`` gives ``sw_rsp_valid_o`` in cycle ``c + 2``. The buffer frees the read
context when it reads the slot for the response or hands it to the merge
unit. It frees a host's write context in the cycle after its B is taken, and the
completion, with tag, generation, entry and the error flag from the write
record, joins the host's completion queue. ``cpl_sent_valid_o`` tells the
scheduler when a completion leaves.

``hf_rmw`` merges the old line with the write buffer entry byte by byte under
the entry's mask. The merged line is poisoned when the old line was poisoned
or uncorrectable, or when the partial write itself carried poison.

``hf_rsp_switch`` runs one iSLIP iteration per cycle between the return
buffers and the hosts that hold an uncommitted response credit. Grants and
matches are combinational in the match cycle, and both sides update their
registered request and open flags from them. Responses are routed to their
host with one register stage.

The host port sends at most one response per cycle. Switch responses cannot
be refused, so the host port keeps ``sw_open_o`` low while an error or
timeout response waits for a credit and a free output cycle.

A request times out at its deadline whether or not the host holds response
credits. The tag moves to its next generation at once, so its real response
can no longer be delivered, and the tag waits in a pending vector until its
timeout response leaves. Error responses leave ahead of waiting timeouts, and
waiting timeouts leave lowest tag first.

Error manager
-------------

``hf_err_mgr`` collects the correction records of the subchannels, AXI write
errors, firewall violations and the events of other units, keeps per-device
counts and leaky buckets, marks failed devices, keeps the poison list and the
event queue, and raises the MSI. It is split into four files.

===================== ========================================================
Module                Contents
===================== ========================================================
``hf_err_mgr``        Input queues, round-robin arbiter, dispatcher, read mux
``hf_err_count``      Counter SRAM, update pipeline, leak sweep, failed-device
                      table, sparing requests
``hf_err_poison``     Poison list SRAM, duplicate filter, list reads
``hf_err_evq``        Event queue, overflow record, MSI
===================== ========================================================

Input queues and dispatcher
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every source has its own first-word fall-through queue in flops: four records
per subchannel and two entries for each write-error, violation and event
source. The inputs are pulses and cannot be held back, so a pulse that meets a
full queue is dropped and its event kind is registered for the overflow
record. A round-robin arbiter over all queues (26 in the default build) loads
one item into the dispatcher register whenever the register is empty or its
item finishes in the same cycle.

The dispatcher spends one cycle per device update. It pushes the item's own
event first (or with the first update), enters uncorrectable and AXI-error
lines into the poison list in the item's first cycle, and then issues one
update per cycle for each device with a nonzero count, lowest device first.
An uncorrectable record issues one update, of its rank's uncorrectable count.
A single-device record and an uncorrectable record therefore take one cycle,
and a steady stream of them runs at one record per cycle. Marking events have priority on the event
queue's push port, and the dispatcher holds its own event for that cycle.

Counter pipeline
~~~~~~~~~~~~~~~~

The corrected count and the bucket live in one 1R1W SRAM word per device, 32
bits wide (``{bucket, corr}``, 16 bits each), at address ``40 s + 10 r + d``.
The address is formed with shifts and adds. An uncorrectable line adds one to
every device of its rank, so the devices of a rank always carry the same
uncorrectable count, and it is kept once per rank in a 16-bit flop counter (32
in the default build). An uncorrectable update skips the SRAM and steps the
counter in U1. A ``DEV_UNCORR`` read takes the rank as the device index times
205 shifted right by 11, which equals the index divided by 10 below 1,029.

============ ================================================================
Stage        Work
============ ================================================================
U0           Choose the operation: clear after reset, leak step, indirect read
             or dispatcher update. Issue the SRAM read.
U1           Take the read word, or the word written in the previous cycle if
             the address matches, apply the 16-bit saturating add or the leak
             step, and write the word back.
U2           Compare the new and old bucket with ``bucket_threshold``, read the
             rank's failed-device entry, and update the table and the sparing
             request vector.
U3           Push the registered marking event into the event queue.
============ ================================================================

The RAM wrapper returns the old word for a read in the cycle of a write to
the same address, so U1 forwards the word written one cycle earlier. Older
writes are returned by the wrapper itself.

An indirect read of ``DEV_CORR`` or ``DEV_UNCORR`` takes the SRAM read port
in its setup cycle, and no update is issued in that cycle. The data leaves the
SRAM output register in the access cycle through a small mux.

After reset the pipeline writes zero to every word, one per cycle (320 cycles
in the default build). Updates wait until the clear is done, and indirect reads
of the counts return zero meanwhile.

Leak sweep
~~~~~~~~~~

A 24-bit counter raises a leak tick every ``leak_period`` cycles. A tick starts
a sweep over every word, which issues one leak step per update slot. The sweep
takes a slot whenever the dispatcher has no update for it, and takes the slot
in any case if it did not step in the previous cycle. A storm of records can
therefore slow a sweep to half rate but never stop it. A sweep finishes within
640 cycles plus the cycles taken by indirect reads. One tick that arrives
during a sweep is remembered and starts the next sweep at once.

Failed-device table and sparing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table holds a failed flag and a device number for each of the 32 ranks
in flops, so the schedulers read it without a port. A marking also sets the
rank's bit in a sparing request vector when ``spare_en`` is set. The request
register is loaded from the lowest pending rank whenever it is empty or
accepted, so its payload is stable while ``spare_valid_o`` waits for
``spare_ready_i``.

Poison list
~~~~~~~~~~~

The list is a 256 by 35-bit 1R1W SRAM written at the entry count. Its read
port serves only indirect reads. A repeat of the most recently entered line
is recognized with one register compare, because a search of the list would
need a read of every entry.

Event queue and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~

Stored records sit in a 63-entry FIFO of ``hf_event_t`` in flops (3,339
bits, below the size that needs the RAM wrapper). The overflow record is
kept in separate flops as eight 4-bit group counts, an 8-bit total and an
open flag, and it is shown at the head once the FIFO is empty. In that cycle
its counts are copied into a second set of flops that holds the closed record
at the head until it is popped, and the first set starts counting again
behind the FIFO. Register software reads the head and pops it in separate
accesses, so a record that went on counting at the head would lose the events
counted in between. The FIFO accepts only 62 events while a closed record
waits, which keeps the queue at 64 records. The losses of one cycle (the lost
push and the registered input drops) are counted per group by an adder tree
before they reach the saturating counters.

Storage
~~~~~~~

============================ ============== =================================
Array                        Size           Implementation
============================ ============== =================================
Device counters              320 x 32 bits  ``hf_ram_1r1w``, three
                                            ``fakeregfile_128x64`` macros
Uncorrectable counts         32 x 16 bits   flops
Poison list                  256 x 35 bits  ``hf_ram_1r1w``, two
                                            ``fakeregfile_128x64`` macros
Event FIFO                   63 x 53 bits   flops
Input queues                 about 3,400    flops
                             bits
============================ ============== =================================

You can elaborate the unit alone in Yosys with ``make elab-errmgr`` and lint
it alone and at two hosts and two subchannels with ``make lint-errmgr``.
Neither target is part of ``make ci``, and this release records no run of
them.

In ``hf_pmc_top`` the failed-device table drives the layout of every rank
together with the sparing engine's watermarks, and the sparing requests go
to the sparing engine, or are taken and dropped in a build without it.

Containment
-----------

``hf_host_contain`` holds the containment state of one port: the fatal flag,
the latched port reset, the drain mode sampled at the request and a count of
the tracker entries the port holds (allocations in, releases out). The reset
input is registered there before it is used, so it has a whole cycle to
reach the port. The port is retiring while it is fatal or in port reset. The
reset is done once the count is zero, the ingress FIFO, decoder and firewall
stages hold no request of the port and no switch match is outstanding, and it
ends at the earliest one cycle after done rises, so that done always comes
before the first fresh credit.

A retiring port works like this:

* The host port grants no credits, stops accepting requests and keeps
  ``sw_open_o`` high. Every switch response it receives is dropped, and its
  entry is released exactly as a sent response would be. Timeouts and error
  responses are dropped.
* The firewall treats every request in its two stages as stale, so the
  ingress FIFO drains through the pipeline without allocating.
* Each scheduler hides the port's doomed heads from arbitration (all of them
  in abort mode, reads in drain mode). A doomed head is removed from
  ``queue[h]`` once neither the check stage nor the park stage holds a
  command of that host. The removal clears the host's park and its place in
  the pending list. One head per cycle and subchannel is removed, lowest host
  first, and passed to the return buffer.
* ``hf_rdbuf`` keeps removed heads in a two-entry queue per host and offers
  them to the switch ahead of that host's reads and completions. They reach
  the port as responses without data, which the port drops and whose entries
  it releases. A removed head never takes a context.
* Commands already issued complete through the normal return path and are
  dropped at the port. Return slots, completion queue places and write
  contexts are therefore freed by their usual rules.

At the start of a reset the port clears its tag table, steps every tag's
generation, flushes its local response queues, drops its response credits
and takes back the request credits the host held. When the reset ends, the
ingress FIFO is empty and the port grants ``IngressDepth`` fresh credits.

Because a port in reset is always open to the switch and takes one response
per cycle, the return buffers never hold its lines for long, and the other
hosts see only the switch slots that the port uses. A port holds at most
``TrkHostMax`` entries, so the retirement is bounded by the memory latency of
its last command plus one release per entry.

The corrector takes every line that needs correction, except plain
reads of a retiring host, which are released poisoned. A partial write whose
read was issued is always corrected and merged. ``hf_subch`` receives the
retiring flag of every host (``host_retire_i``) for this rule.

Latency budget
--------------

An unloaded read with a zero remainder must reach its first response beat
within 20 cycles of acceptance, not counting the time the memory takes. The
planned stages are:

======================================== ======
Stage                                    Cycles
======================================== ======
Host port request stage                  1
Tag check and ingress FIFO push          1
Ingress FIFO to the decoder              1
Window decode                            1
Permission read and tag lookup           1
Check, allocation and queue push         1
Arbitration                              1
Line-order check and issue               1
AR output queue                          1
R capture and slot record lookup         1
Remainder, two stages                    2
Slot write and in-order release          1
Ready list to switch request             1
Match and slot read                      2
Switch routing register                  1
Host port switch response stage          1
Host port response register              1
======================================== ======

That is 19 cycles. The testbench measures the figure (``test-top``,
latency test).

Register block
--------------

``hf_regs`` decodes the APB address in the setup phase and registers the read
word and the error flag, so ``apb_prdata_o`` and ``apb_pslverr_o`` come from
flops in the access phase. Writes take effect at the end of the access phase.
A flag records that the setup phase was seen, and an access phase without it
(cut by ``rst_ni``) is refused.

The shadow and active copies of the core settings are two ``hf_rt_cfg_t``
registers. The settings of the scrubber, the sparing engine and the extent
manager sit in generate blocks that exist only when ``Cfg.ScrubEn``,
``Cfg.SparingEn`` or ``Cfg.ExtentMgrEn`` is set. Otherwise their fields are
constants at their reset values and their addresses are refused. A commit
copies every shadow in one cycle. These copies and the extent command are
kept in ``hf_regs_cfg``, and ``hf_regs`` keeps the address decode, the bus
phases and the line counters. An extent command leaves as a one-cycle
pulse ``ext_cmd_valid_o`` in the cycle after its commit, built from the
active copies that the commit has just written.

The per-subchannel line counters take ``hf_corr_rec_t`` records with a valid
bit from every subchannel, one record per subchannel per cycle, and saturate.

Counters and the poison list that live in the error manager's SRAM are read
through an indirect port. In a read's setup phase ``stat_rd_o`` is high with
``stat_sel_o`` (0 ``DEV_CORR``, 1 ``DEV_UNCORR``, 2 ``POISON_LINE``, 3
``POISON_INFO``) and ``stat_idx_o`` (device or entry). The owning unit must
present ``stat_data_i`` from a register in the next cycle, which is the access
phase, and ``hf_regs`` passes it to ``apb_prdata_o`` unregistered.

``EVQ_POP`` drives ``evq_pop_o`` for one cycle in the access phase of the
write, so a read of ``EVQ_HEAD*`` that follows at once already sees the next
record.

Error injection is placed in the scheduler's issue path. The top level
compares ``INJ_CTRL`` enable and subchannel and hands each slice one bit
``inj_hit_i``, so the slices stay identical. ``hf_sched_issue`` compares the
rank of each line entering the encoder and builds a 640-bit XOR mask from the
pattern and the device, which ``hf_ecc_enc`` applies after it has taken the
clean data. A match drives ``inj_fired_o``, which clears a once-injection in
the register block at the next edge, before the next line can enter the
encoder.

Corrector
---------

``hf_corrector`` decodes one line at a time in each stage and keeps its
lines in order from input to output. A line is accepted when its 16-entry
line store and its 2-entry input queue both have room. The data and the
metadata are written to the line store (``hf_ram_1r1w``), and the remainder
and layout enter the input queue (``hf_corr_syn``), whose head feeds the
constant syndrome map. The queue is kept short on purpose. A line accepted
behind a full queue and four busy locator units still leaves within 48
cycles, so ``in_ready_o`` drops before the latency limit could be broken.

Four Berlekamp-Massey units (``hf_corr_bm``) take lines in turn and run one
step per cycle. A normal line needs 16 steps. The first is done while the
unit loads, because it needs no multiplier, so a unit is busy for 16 cycles
including the load and the four units accept a line every 4 cycles. An
erasure line starts at step 8 and needs 9 cycles. Results are collected in
the same turn, so a short erasure line waits behind an earlier normal line.

The evaluator (``hf_corr_omega``) forms the 12 coefficients of Omega in
three passes of 26 multipliers. The search (``hf_corr_chien``) evaluates
Lambda and Omega at 20 positions a cycle, so the 80 positions take 4 cycles,
and the next line loads during the last of them. Two more stages invert the
odd part of Lambda through the table and multiply. The output stage reads the
line store one cycle ahead, adds the error values and registers the result.
When ``out_ready_i`` is low the search and output stages hold as a whole.

Stage budget
~~~~~~~~~~~~

The budget counts cycles from the fast check's result to the slot write of
the corrected line, with the corrector empty.

======================================== ======
Stage                                    Cycles
======================================== ======
Input queue write                        1
Syndrome map and locator unit load       1
Berlekamp-Massey, steps 1 to 15          15
Evaluator load and three passes          4
Search load and four chunks              5
Inverse table, multiply and placement    2
Line store read, error add, output       1
Slot write                               1
======================================== ======

That is 30 cycles against the limit of 48. The deepest logic per stage is one
locator step: a 13-term discrepancy (a multiplier and a 13-input XOR tree)
followed by a multiplier and an XOR, about 20 gate levels. Every other
stage holds at most one general multiplier, or constant multipliers and an
XOR tree of up to 13 terms.

Background engines
------------------

The scrubber (``hf_scrubber``) and the sparing engine (``hf_sparing``) reach
each subchannel through its background port. Per subchannel an
``hf_bg_arb`` puts the sparing engine first. It keeps a request that was
presented but not taken until it is taken, so the request at the port never
changes under a low ready, and it returns every ``bg_done`` to the engine
named by its kind. Unlocks come from the sparing engine alone. The top level
builds each engine only when ``Cfg.ScrubEn`` or ``Cfg.SparingEn`` is set and
otherwise ties its outputs off. The sparing events join the error manager as
its second event source after the extent manager.

Scrubber
~~~~~~~~

Every subchannel has its own patrol timer, patrol pointer, 8-line demand
queue (``hf_fifo`` in flops) and request register. The request register is
loaded from the demand queue first, else from a due patrol read, whenever it
is empty or taken, so a request is held stable until the port takes it and
one request a cycle can leave. The timer counts up to ``scrub_interval`` - 1
and compares with ``>=``, so a shorter interval takes effect at once. Only a
due flag is kept, not a count, so a slow port loses patrol reads instead of
queuing them. A repeated record is recognized against the last line pushed,
a single compare, because a search of the queue would need every entry. Four
32-bit saturating counters per subchannel give the status registers.

Sparing engine
~~~~~~~~~~~~~~

The engine holds one rank: its subchannel, rank and device, the end line,
the next line to issue and the watermark, as 31-bit counts so that the end
of a whole rank (2^30) can be named, and the retry limit taken from
``spare_retry`` at the start. Lines in flight sit in a window of
``Cfg.SpareInFlight`` slots (8, a power of two, at most 16) indexed by the
low bits of the rank line. The window holds exactly the lines from the
watermark to the next line, so lines in flight are distinct by construction
and a slot needs only a state (free, issued or retry) and an 8-bit error
count, not a line. A published line has a free slot and its window bit set.

Every rank keeps its watermark and ``SpareInFlight`` window bits in flops
(about 1,300 bits for 32 ranks), which feed ``hf_rank_state_t`` of every
subchannel directly. A bit is set by the OKAY completion of its line and
cleared only when the watermark steps over that line. The bits never shift,
because a shift would lose a bit set in the cycle the watermark moves.

=========================== ================================================
Event                       Action
=========================== ================================================
Request register free       Load a retry slot (lowest first), else the next
                            line if the window has room, the end is not
                            reached and its window bit is clear
Next line published         Take it as done with no read (restart only)
``bg_done`` with OKAY       Set the window bit, slot to free, unlock the
                            write context two cycles later
``bg_done`` with an error   Unlock the write context, raise
                            ``HF_EV_SPARE_ERR``. Slot to retry and count
                            the error, or, at the limit, stop the pass
Window bit at the watermark Advance the watermark by one, clear the bit
Watermark at the end        Raise ``HF_EV_SPARE_DONE``, accept the next rank
=========================== ================================================

Unlocks pass two registers behind the completion, so the scheduler sees the
window bit a cycle before the line's lock is released and no access can
issue in between with the old layout. An OKAY line therefore releases its
lock and its write context without waiting for the watermark, and a line
holds a reserved write context only from its read to its completion. The
watermark advances at most one line a cycle. At the last line of a rank it
saturates at 0x3FFFFFFF and sets the spared flag in the same step, since the
saturated watermark does not cover the last line once its bit is cleared.

A line given up stops the pass. From the completion that gives it up, no
new line and no retry is loaded. The engine waits until no slot is issued,
the request register is empty, the unlock registers have drained and the
watermark has no published line to step over. Late OKAY completions set
their bits as usual and late errors only free their slots. Then the retry
slots are freed, since their lines are still stored degraded and hold no
lock, and the engine raises ``HF_EV_SPARE_STOP`` with the given-up line in
``info``, marks the rank stopped and goes idle.

A restart sets a pending bit for every stopped rank. While idle and
``spare_en`` is set, the engine starts the lowest pending rank before it
accepts a start from the error manager, with the failed device it kept from
that rank's first start and the ``spare_limit`` and ``spare_retry`` of that
moment. A started rank loses its stopped and pending bits. A restart begins
with the watermark and the next line both at the stored watermark. A next
line whose window bit is set was published by the stopped pass, so it
enters the window as done, with no read, no lock and no context, and the
watermark passes it like any published line. Stopped bits, pending bits and
kept devices (about 200 flops for 32 ranks) are cleared only by ``rst_ni``.

A sparing line takes a read latency, the corrector, the merge and a write
latency. It holds one of the ``WrCtxRsv`` write contexts that its
subchannel keeps for the scrubber and the sparing engine from its read until
two cycles after its completion. A retry waits only for lines that are
themselves in flight, so the engine makes progress with any window size. The
unit test "retry behind published lines" fails the slow line at the
watermark once while the faster lines above it publish.

The sparing rate is bounded by ``SpareInFlight`` divided by the time a line
is in flight, from its request to its completion. The scheduler's one
background place accepts a request every 3 cycles and the corrector a line
every 4 cycles, so neither limit is reached with 8 lines. The target is the
corrector's rate of one line every 4 cycles (0.25 lines a cycle). It needs
one line in flight for every 4 cycles of a sequence.

============================= ======== ========= ========== ==============================
Run                           Lines in Reserved  Lines a    Make target
                              flight   contexts  cycle
============================= ======== ========= ========== ==============================
Unit, 40-cycle sequences      8        8         0.181      ``make test-sparing``
Unit, 40-cycle sequences      16       16        0.355      ``make test-sparing`` (wide)
Top level, 80-cycle reads     8        8         0.054      ``make test-top`` (spare_rate)
============================= ======== ========= ========== ==============================

Each unit run spares 256 lines. The top-level run spares 1,024 lines of a
rank whose failed device still returns garbage, with 20-cycle writes. There
a line takes 139 cycles on average from AR to OKAY B, which with 8 lines in
flight gives the rate in the table. The window of 8 lines, not the context reserve,
bounds that figure. Reaching the target at the top level would need about 38 lines in
flight and as many reserved write contexts per subchannel, and a window
wider than the 8 bits that ``RANK_STATE`` shows.

Assertions in the engine check that the watermark passes only a published
line and moves by at most one line, that every slot in use lies in the
window, that a new line takes a free slot with a clear window bit, that a
published line is never in flight, that completions belong to an issued
line of the active rank, that a window bit is set while the line's lock is
still held and that an OKAY line is unlocked only while its bit is set or
after the watermark has passed it, and that requests are held stable until
taken. For a stopped pass they check that nothing is loaded, that the
watermark stays at or below the given-up line and that the stop event
leaves no slot issued and no unlock in flight. A rank that is not running
keeps its watermark and window bits unchanged.

AES pipelines
-------------

``hf_aes_enc`` and ``hf_aes_dec`` are the AES-128 primitives of inline
encryption (``rtl/crypto``). A block and its key enter in every cycle in which
``in_valid_i`` is high, with no stall and no restriction on the key, and the
result appears with ``out_valid_o`` and the block's ``in_meta_i`` exactly
``hf_aes_pkg::AES_LATENCY`` cycles later, which is 7. Units that hold a
pipeline take the latency from that constant. Every stage registers its
outputs, and only the valids are reset.

=============== ========================================== ==========================================
Port            ``hf_aes_enc``                             ``hf_aes_dec``
=============== ========================================== ==========================================
``in_block_i``  Plaintext                                  Ciphertext
``in_key_i``    Cipher key (round key 0)                   Round key 10 of the cipher key
``out_block_o`` Ciphertext                                 Plaintext
=============== ========================================== ==========================================

Byte k of a block or key is bits ``[8k+7:8k]``, and byte 0 is the first byte of
the input, cipher key or round key in FIPS 197. The FIPS 197 Appendix C.1 key
is therefore ``128'h0f0e0d0c0b0a09080706050403020100``.

Stages
~~~~~~

Each pipeline is a chain of seven stages (``hf_aes_enc_stage``,
``hf_aes_dec_stage``). Every round is split into two pieces at a cut inside
its S-boxes: the head applies (Inv)ShiftRows and runs the S-boxes up to the
cut, and the tail finishes them and applies the rest of the round. Piece
2r - 2 is the head and piece 2r - 1 the tail of round r, and the
``FirstPiece`` and ``Pieces`` parameters of a stage name its pieces.

===== ======== ========================== ==============================
Stage Pieces   Data                       Key
===== ======== ========================== ==============================
0     0, 1     add the input key, round 1 key step 1, head of key step 2
1     2 to 4   round 2, head of round 3   rest of key step 2, key step 3
2     5 to 7   tail of round 3, round 4   key step 4, head of key step 5
3     8 to 10  round 5, head of round 6   rest of key step 5, key step 6
4     11 to 13 tail of round 6, round 7   key step 7, head of key step 8
5     14 to 16 round 8, head of round 9   rest of key step 8, key step 9
6     17 to 19 tail of round 9, round 10  key step 10
===== ======== ========================== ==============================

A stage therefore holds one and a half rounds, and the first stage, whose
inputs arrive late by the input delay, holds one. The key runs half a round
ahead of the data. Key step r, which forms round key r (encryption) or round
key 10 - r (decryption), finishes beside the head of round r, so a tail
always finds its round key complete, and the next key step starts beside
the tail. Encryption steps the key forward from round key 0. Decryption
steps it back from round key 10, and its S-box word is word 3 XOR word 2 of
the later round key. A round of either direction holds 20 S-boxes, 16 on
the data and 4 in the key step.

A register after a head holds, for every byte, the shifted byte and four
signals of the S-box middle part (m37 to m40 of the circuit below), 192
bits for a block and 16 for the key step. The stage after it forms the
S-box top layer again from the byte, in parallel with the rest of the
middle part, because only the last products need it. A register after a
tail holds the 128-bit block, and the key register holds the 128-bit round
key. The last stage has no key output, and synthesis removes its key
register.

Round logic
~~~~~~~~~~~

The S-box is the depth-16 circuit of Boyar and Peralta ("A depth-16 circuit
for the AES S-box"), written as equations in ``hf_aes_pkg``. Its middle part,
the inversion in GF(2^8), and its forward bottom layer are typed in from the
paper. The forward top layer and both inverse layers are single XOR layers,
derived from the paper's forward layers and the affine map of FIPS 197, which
keeps each of them at three or four gate levels. The middle part is written
as two functions that meet at the cut.

The round key is added inside other XOR layers, so it costs no gate level
of its own. In encryption, MixColumns and AddRoundKey form one XOR layer
per output bit (up to seven column bits and the key bit). In decryption the
key byte joins the inverse bottom layer, and InvMixColumns is one XOR layer
per output bit (up to 19 inputs), which saves two gate levels against the
form built on MixColumns. No S-box is a table, so no memory is inferred.

Timing
~~~~~~

The figures below are from the unit synthesis of ``make synth``, each unit
run alone with ``make build/synth/UNIT/buffered``, at the slow corner and at
the period of 2,353 ps with 20 % of it taken by the input and output delays,
after fanout buffering. The stage rows are a middle stage (pieces 2 to 4) on
its own, whose inputs are ports with the input delay.

==================== ====== ========= ===================================
Unit                 Cells  Slack, ps Worst path
==================== ====== ========= ===================================
``hf_aes_enc_stage`` 6,184  +324      key input to key register
``hf_aes_dec_stage`` 7,338  +122      data input to data register
``hf_aes_enc``       45,685 +428      key input to the first key register
``hf_aes_dec``       48,402 +233      stage 1 to stage 2 data registers
==================== ====== ========= ===================================

Every unit meets the clock. Without fanout buffering the pipelines have
+454 ps (``hf_aes_enc``) and +408 ps (``hf_aes_dec``). The decryption
stages that hold two tails (2, 4 and 6) are the longest, because the
InvMixColumns layer is two gate levels deeper than MixColumns. Both
pipelines exceed the planned 36,000 cells.

XTS write path
--------------

Each subchannel gets one ``hf_xts_tweak`` and one ``hf_xts_enc``, which
compute the tweaks of its keyed commands and encrypt its write lines. Both
are built from ``hf_aes_enc`` and listed in ``rtl/crypto/crypto.f``, and they
are not yet instanced in ``hf_subch``. The AES pipelines take their inputs
without a register and lose most of their slack on paths from the inputs, so
both units register the command or line and then the key before the first AES
stage. Every command and line, keyed or not, passes the same stages, so the
outputs leave in input order at a fixed latency and never stall.

Tweak engine
~~~~~~~~~~~~

The scheduler hands ``hf_xts_tweak`` at most one command a cycle at issue. A
command of a key ID other than 0 reads K2 from the key store in that cycle.
The tweak input ``{93'b0, subch_i, line}`` is registered with the command, the
key one cycle later, and ``hf_aes_enc`` then forms T0 = AES-Enc(K2, tweak
input). A command of key ID 0 reads no key and runs under a zero key, and its
T0 is meaningless. A write leaves on ``wr_valid_o`` with its key ID and
``meta_t``, to travel with its data to the encryptor.

A keyed read writes its T0 at its ARID into the read tweak store, which has
one copy per read port. Each copy is an ``hf_ram_1r1w`` of ``RdCtx`` words of
128 bits (two ``fakeregfile_128x64`` macros). The ready bit of a context is
set in the cycle after the write, when both ports already return the new T0,
and cleared in the cycle after the context is issued again. A read of key ID
0 writes nothing and leaves its ready bit clear. The scheduler must not issue
a read context again while its tweak is still in the pipeline, which an
assertion checks.

============================ === ============ ================================================
Port                         Dir Width        Meaning
============================ === ============ ================================================
``subch_i``                  in  3            Subchannel number, constant out of reset
``issue_valid_i``            in  1            Command issued
``issue_key_id_i``           in  6            Key ID of the command, 0 for plaintext
``issue_line_i``             in  32           Subchannel line address
``issue_read_i``             in  1            Read, its T0 goes to the tweak store
``issue_rctx_i``             in  7            Read context (ARID) of a read
``issue_meta_i``             in  ``meta_t``   Write tag, returned on ``wr_meta_o``
``tweak_key_rd_valid_o``     out 1            K2 read, only for key IDs other than 0
``tweak_key_rd_id_o``        out 6            Key ID of the read
``tweak_key_rd_i``           in  128          K2, the cycle after the read
``wr_valid_o``               out 1            Write tweak valid
``wr_key_id_o``              out 6            Key ID of the write
``wr_tweak_o``               out 128          T0 of the write
``wr_meta_o``                out ``meta_t``   Write tag
``tweak_rd_valid_i[p]``      in  1            Store read, port 0 for R capture and 1 for the
                                              corrector output
``tweak_rd_ctx_i[p]``        in  7            Context read
``tweak_rd_o[p]``            out 128          T0 of the context, the cycle after the read
``tweak_ready_o[c]``         out ``RdCtx``    T0 of context ``c`` is in the store
============================ === ============ ================================================

Line encryptor
~~~~~~~~~~~~~~

``hf_xts_enc`` sits between the write buffer and merge and ``hf_ecc_enc`` and
takes one line a cycle, each with its own key ID. A keyed line reads K1 as it
enters. In the next cycle T1 to T3 are formed from T0 by multiplication by
alpha, and the four blocks P(j) xor T(j) are registered with the key. Four
``hf_aes_enc`` encrypt them, and block ``j`` carries T(j) beside it as its
``meta_t``, so C(j) is formed after the last stage and registered for the
encoder, whose input feeds a deep parity network. A line of key ID 0, which
includes every scrub and sparing write-back, reads no key. Its blocks travel
in place of the tweaks and leave unchanged. The key store's retire port
``HF_KEY_RETIRE_WRITE`` is raised with the output of every keyed line, which
is its last use of the key.

======================== === ============ ====================================================
Port                     Dir Width        Meaning
======================== === ============ ====================================================
``in_valid_i``           in  1            Line valid
``in_data_i``            in  512          Plaintext, block ``j`` in bits ``128j+127`` to
                                          ``128j``
``in_key_id_i``          in  6            Key ID, 0 for plaintext
``in_tweak_i``           in  128          T0 of the line, unused for key ID 0
``in_meta_i``            in  ``meta_t``   Line fields, returned on ``out_meta_o``
``enc_key_rd_valid_o``   out 1            K1 read, only for key IDs other than 0
``enc_key_rd_id_o``      out 6            Key ID of the read
``enc_key_rd_i``         in  128          K1, the cycle after the read
``out_valid_o``          out 1            Line valid
``out_data_o``           out 512          Ciphertext, or the plaintext of key ID 0
``out_meta_o``           out ``meta_t``   Line fields
``key_retire_valid_o``   out 1            A keyed line left
``key_retire_id_o``      out 6            Its key ID
======================== === ============ ====================================================

Latency
~~~~~~~

Both units have a fixed latency in ``hf_aes_pkg::AES_LATENCY``, 7 at present.
``make test-xts-wr`` checks every output in exactly the cycle given here.

======================================================= ========================= ======
Path                                                    Cycles                    Now
======================================================= ========================= ======
``issue_valid_i`` to ``wr_valid_o`` or the store write  ``AES_LATENCY + 2``       9
``issue_valid_i`` to ``tweak_ready_o``                  ``AES_LATENCY + 3``       10
``in_valid_i`` to ``out_valid_o``, ``key_retire_*``     ``AES_LATENCY + 3``       10
======================================================= ========================= ======

Timing
~~~~~~

``make build/synth/hf_xts_tweak/buffered`` and ``make
build/synth/hf_xts_enc/buffered`` give these figures at the slow corner, with
the same period, input and output delays and fanout buffering as the AES
pipelines. They were measured on the earlier AES pipelines of five stages
and have not been measured again on the seven-stage pipelines.

================ ======= ======================== =========
Unit             Cells   Macros                   Slack, ps
================ ======= ======================== =========
``hf_xts_tweak`` 43,440  4 ``fakeregfile_128x64`` +2.6
``hf_xts_enc``   150,179 none                     -95.4
================ ======= ======================== =========

Both worst paths run from the registered key through the first AES stage. In
``hf_xts_enc`` one key register feeds all four pipelines, which makes its
fanout four times that of ``hf_xts_tweak``, and the path misses the clock.
Before buffering, the worst path of ``hf_xts_enc`` is the key ID 0 select of
the masks, whose select fans out to 1,152 flops (-1,589 ps).

XTS read path
-------------

``hf_xts_dec`` (``rtl/subch``) decrypts the keyed lines of one subchannel. It
holds four ``hf_aes_dec`` for the main path, which takes every keyed line at R
capture, and one more for the corrector path, which decrypts the corrector's
keyed output one block a cycle. The unit is not instanced in the block yet,
and ``rtl/crypto/xts_dec.f`` lists it with the packages and pipelines it
needs.

A line enters the main path in any cycle, under any key ID. In that cycle the
unit reads T0 of its read context from tweak store port 0 and round key 10 of
K1 from key store port ``HF_KEY_DEC_READ``. In the next cycle it forms T1 to T3
by multiplying by alpha and registers the four whitened blocks with the key,
because the first AES stage has no time left for the whitening. The blocks then
pass the four pipelines side by side, and the tweaks travel as their meta to
the XOR at the output. The corrector path reads tweak store port 1 and key
store port ``HF_KEY_DEC_CORR`` at its handshake, then sends block j whitened
with Tj in each of the next four cycles, doubling one tweak register, and
collects the blocks into a line. It takes a new line in the cycle in which the
last block of the previous one is sent, so it keeps up with the corrector's
one line every 4 cycles.

================================ ====== ==========================================================
Port                             Dir    Use
================================ ====== ==========================================================
``in_valid_i``                   in     Keyed line at R capture, no stall
``in_data_i``                    in     Ciphertext, block j at bits ``[128j+127:128j]``
``in_key_id_i``                  in     Key ID, never 0
``in_arid_i``                    in     Read context, the tweak store index
``in_meta_i``                    in     Record of type ``meta_t``, returned with the line
``discard_i``                    in     Nonzero remainder of the line that entered
                                        ``DiscardStage`` cycles earlier
``out_valid_o``                  out    Plaintext of a clean line
``out_discard_o``                out    The line was discarded, and ``out_data_o`` is not valid
``out_data_o``, ``out_meta_o``   out    Plaintext and record
``corr_in_valid_i``              in     Corrected keyed line, held until taken
``corr_in_ready_o``              out    Taken this cycle, at most once in 4 cycles
``corr_in_data_i`` and others    in     Ciphertext, key ID, read context and record as above
``corr_out_valid_o``             out    Plaintext of a corrected line, no stall
``corr_out_data_o``,             out    Plaintext and record
``corr_out_meta_o``
``tweak_rd_valid_o[1:0]``,       out    Tweak store reads, port 0 main and port 1 corrector
``tweak_rd_ctx_o[1:0]``
``tweak_rd_i[1:0]``              in     T0, the cycle after the read
``tweak_ready_i``                in     T0 of a context is in the store, for assertions only
``dec_key_rd_valid_o``,          out    Key store reads on ``HF_KEY_DEC_READ`` and
``dec_key_rd_id_o``                     ``HF_KEY_DEC_CORR``
``dec_key_rd_i``                 in     Round key 10 of K1, the cycle after the read
``key_retire_valid_o[1:0]``,     out    Key store retire events, [0] for ``HF_KEY_RETIRE_READ``
``key_retire_id_o[1:0]``                and [1] for ``HF_KEY_RETIRE_CORR``
================================ ====== ==========================================================

======================================== ====================== =======
Figure                                   Cycles                 Value
======================================== ====================== =======
Main path, entry to output               ``AES_LATENCY`` + 2    9
Corrector path, handshake to output      ``AES_LATENCY`` + 5    12
Corrector path, handshake to handshake   4                      4
======================================== ====================== =======

Synthesized alone (``make build/synth/hf_xts_dec/buffered``), the unit has
215,441 cells and a slack of -270.7 ps at the slow corner after buffering,
measured on the earlier AES pipelines of five stages and not yet again on the
seven-stage pipelines. The worst path ran from the whitened key register
through the first stage of ``hf_aes_dec``, the miss of that pipeline at the
time.

Both latencies are fixed, and each path keeps its input order. With the check
two cycles long, a clean keyed line reaches the slot 7 cycles after a line of
key ID 0 would. The unloaded clean read of key ID 0 measures 19 cycles, so a
clean keyed read would take about 26 against its figure of 24 cycles unless
the integration saves two cycles elsewhere on the keyed path.

A line is discarded when ``discard_i`` is high exactly ``DiscardStage``
cycles (2 by default, less than the main path latency) after the line
entered. The line still leaves the main path at its fixed latency, with
``out_discard_o`` in place of ``out_valid_o``, and its speculative plaintext
must be dropped. The line is then corrected, and the corrector hands its
stored ciphertext to the corrector path under the same read context and key
ID. ``discard_i`` must be low in every other cycle.

Each keyed line retires its key ID once. Retire port 0 is raised with
``out_valid_o`` for a clean line, and port 1 with ``corr_out_valid_o``. A
discarded line raises neither. A line found uncorrectable or poisoned, and a
line dropped by a port reset, never leaves this unit, so the logic that drops
it must retire it on the same ports. Port 0 can be high in every cycle and port
1 in one cycle of every 4.

Every line must be keyed and its tweak must be ready. Assertions check that
no line enters either path with key ID 0, a key ID at or above ``KeyIds`` or a
clear ``tweak_ready_i`` bit, that ``discard_i`` falls only on a line, that a
corrector line is held stable until taken, and both latencies.

``make test-xts-dec`` runs the unit against the C reference model through
DPI, with the key store and the tweak store written as behavioural models in
the testbench. It checks every line's plaintext, record, exit flag and retire
event, the order and both latencies, at one line a cycle with a new key ID in
every cycle, 20 % of the lines discarded and corrupted before the check, the
corrector path offered a line in every cycle, idle gaps, new keys between
phases, and an asynchronous reset with lines in flight followed by traffic in
the first cycle after it. The IEEE 1619 XTS-AES-128 vectors 1 to 9 are run on
both paths. Vectors 1 to 3 have a 32-byte data unit, which fills blocks 0 and 1
of one line. The 512-byte units of vectors 4 to 9 fill eight lines each, line
k starting at T0 times alpha to the power 4k. No vector of the fixture needs
ciphertext stealing.

Key store and key manager
-------------------------

Inline encryption keeps one key manager (``hf_key_mgr``, ``rtl/core``) and a
key store in every subchannel (``hf_key_store``, ``rtl/subch``). The manager
runs the key commands and writes each result into every store at once. A
store holds the subchannel's copy of the keys, the key ID of each of its
1,024 extent slots and, per key ID, the count of keyed commands that it has
issued and that have not passed their last use of the key. Both units are
built and tested on their own and are not instanced in the block yet.

Key store
~~~~~~~~~

K1, K2 and the decryption key (round key 10 of K1) each sit in RAMs of
``KeyIds`` words of 128 bits behind ``hf_ram_1r1w``. The decryption key has
one RAM per read port, so the two ports never wait for each other. The slot
table packs two 6-bit key IDs into each of its 512 words, and a pool map
write sets one half through the write mask. After ``rst_ni`` the store writes
key ID 0 into every word, one word a cycle, and raises ``ready_o`` exactly 512
cycles after reset ends. Every read returns its data in the cycle after its
valid. A read in the cycle of a write to the same word returns the old
contents.

Each key ID other than 0 has a counter of ``ceil(log2(RdCtx + WrCtx + 1))``
bits (8 in the default build). In one cycle it takes the issue and up to three
retires, which may name the same key ID, and ``busy_o`` of a key ID is set
while its counter is not zero. The key RAMs are not cleared at reset,
because an invalid key ID is never named by an extent.

======================== ====== =================================================
Port                     Dir    Use
======================== ====== =================================================
``key_wr_valid_i``,      in     Copy write from the key manager, ``id``, ``k1``,
``key_wr_i``                    ``k2`` and ``dec_key``
``ext_wr_valid_i``,      in     Key ID of one extent slot from the pool map
``ext_wr_i``
``ext_rd_valid_i``,      in     Key ID lookup of a slot, ``ext_rd_id_o`` in the
``ext_rd_slot_i``               next cycle
``tweak_key_rd_*``       in/out K2 read for the tweak engine
``enc_key_rd_*``         in/out K1 read for the encryptors
``dec_key_rd_*``         in/out Two decryption key reads, the main decryptor
                                (``HF_KEY_DEC_READ``) and the corrector's
                                (``HF_KEY_DEC_CORR``)
``issue_valid_i``,       in     Keyed command issued
``issue_id_i``
``retire_valid_i``,      in     Keyed commands past their last key use, ports
``retire_id_i``                 ``HF_KEY_RETIRE_WRITE``, ``READ`` and ``CORR``
``busy_o``               out    Per key ID, commands in flight
``ready_o``              out    Slot table swept to key ID 0
======================== ====== =================================================

The assertions of the store check that no counter underflows or passes
``RdCtx + WrCtx``, that a copy write names a key ID whose counter is zero and
that is not issued in the same cycle, that no read, issue or retire names key
ID 0, and that the slot table is neither read nor written before
``ready_o``.

Key manager
~~~~~~~~~~~

The manager has the eight staging registers, a working copy of K1 and K2, and
valid, owner and extent count per key ID. A commit with go
(``cmd_valid_i``) is checked in its own cycle, and the reasons are tested in
the order of the table below, so that only the first that applies is
reported. A key ID at or above ``KeyIds`` is refused like key ID 0, which
can happen only in a build with fewer than 64 key IDs. Every commit clears
the staging registers, and only a taken command copies them into the working
copy first.

============================= ==================================================
Check                         Reason
============================= ==================================================
``path_busy_i`` or a key      ``HF_KEY_WHY_BUSY``. Only ``error`` and ``why``
command running               of the status change.
Key ID 0                      ``HF_KEY_WHY_ZERO``
Extent count not zero         ``HF_KEY_WHY_IN_USE``
Load with owner at or above   ``HF_KEY_WHY_OWNER``
``NumHosts``
============================= ==================================================

A taken command derives round key 10 of K1 with ``hf_aes_pkg::key_expand``, one
step a cycle for ten cycles, and meanwhile watches ``key_busy_i`` of its key
ID, which is the OR of every store's ``busy_o``. When both are done it
drives one ``key_wr_valid_o`` in the next cycle (zero keys for an erase) and
updates valid and owner. The cycle after that, it sets ``done`` and raises
its event. ``done`` is therefore set 14 cycles after the commit of a load and
4 cycles after that of an erase, when no busy bit holds them. The working copy and the round key are cleared at the end. When a
refusal falls in that last cycle, the refusal's event goes first and the end
waits one cycle. ``event_o`` carries ``HF_EV_KEY_CMD`` with the key ID in
``info[5:0]``, the operation in ``info[8]``, the reason in ``info[14:12]``
and, for a load that was carried out, the owner as a one-hot ``hosts``.

======================== ====== =================================================
Port                     Dir    Use
======================== ====== =================================================
``stage_wr_valid_i``,    in     APB write of a staging register, index 0 to 3 for
``stage_wr_index_i``,           ``KEY_K1_0`` to ``KEY_K1_3``, 4 to 7 for
``stage_wr_data_i``             ``KEY_K2_0`` to ``KEY_K2_3``
``cmd_valid_i``,         in     Commit with ``KEY_CMD`` go, and the committed
``cmd_i``                       ``KEY_TARGET`` and operation
``path_busy_i``          in     Extent command running, partition load not ended,
                                or extent go in the same commit
``busy_o``               out    Key command running, for the command path
``status_o``             out    ``KEY_STATUS``
``event_valid_o``,       out    One event per command
``event_o``
``ext_inc_valid_i``,     in     Add or share with a key ID other than 0
``ext_inc_id_i``
``ext_dec_valid_i``,     in     Release of such an extent completed
``ext_dec_id_i``
``key_busy_i``           in     OR of every subchannel's ``busy_o``
``key_wr_valid_o``,      out    Copy write to every key store
``key_wr_o``
``info_o``               out    ``KEY_INFO`` per key ID
``key_valid_o``,         out    Valid and owner per key ID, for the add and share
``key_owner_o``                 checks
======================== ====== =================================================

Both units meet timing at the slow corner after fanout buffering, measured
as for the AES pipelines (``make build/synth/hf_key_store/buffered`` and
``make build/synth/hf_key_mgr/buffered``). The store's cells do not include
its twelve register file macros (four of 128 by 64 bits for the slot table
and eight of 64 by 64 bits for the keys). The worst path of each unit starts
at an input, in the counter update of the store and in the extent count
update of the manager.

================ ====== =========
Unit             Cells  Slack, ps
================ ====== =========
``hf_key_store`` 6,829  +1,277
``hf_key_mgr``   11,972 +957
================ ====== =========

Verification
~~~~~~~~~~~~

``make test-keys`` runs one testbench per unit (``dv/unit/keys``) on seed 5,
each checked against a model written from the specification. The key store
testbench checks the 512-cycle sweep after reset and the first lookup after
it, every port after writes, and 20,000 cycles of random issues and retires
with copy writes only to drained key IDs, and then repeats the sweep and
traffic after a reset in mid-traffic. The key manager testbench takes the
expected decryption key from the C model's key expansion through DPI and
covers loads, reloads, erases, every refusal, a command that waits for busy
bits which clear later, staging writes during a command, a refusal in the
last cycle of a command, 600 random commands with extent traffic, and a reset
while a load waits. It builds with six hosts, so that an owner can be out of
range.
