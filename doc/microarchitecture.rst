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
register block drives. Until the register block is built, the top level drives
it with ``hf_default_rt_cfg``.

Handshakes
----------

A valid and ready pair transfers when both are high in one cycle. Valid never
waits for ready, and the payload stays stable while valid is high and ready is
low. Pulse interfaces (``*_valid`` without ``*_ready``) carry one item in each
cycle in which valid is high and cannot be refused.

Host slice
----------

The host port accepts a request when the host holds a credit. It checks the
opcode, mask and tag, marks the tag busy with the tag's current generation
and pushes the request into the 16-entry ingress FIFO. Its output is an
``hf_pipe_t`` with the tag, generation, address, mask, poison and data.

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
generation. A bind that arrives after a timeout is ignored, and the entry is
freed when its late response is discarded.

A pool-map revoke clears the permission held by any request of the revoked
extent in either firewall stage, and the permission copy forwards a write to
a read of the same word in the same cycle.

Tracker
-------

The tracker holds ``TrkEntries`` entries in ``TrkBanks`` banks. In cycle
``c`` the registered offer to host ``h`` comes from bank ``(h + c) mod
TrkBanks``, so no two hosts write one bank of the write buffer in the same
cycle. A host may take its offer in the cycle it is shown. The offer already
respects the reservation rules: a host below ``TrkReserved`` entries always
gets an offer when its bank has a free entry, a host at ``TrkHostMax`` never
does, and other hosts draw on the shared remainder. An entry is released by
the host port when its response leaves, or when a stale response is
discarded.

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
             holders. The entry stays releasing after a timeout.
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
issue until ``*ctx_free`` (the response or completion has left the host
port, or the merge unit has taken the old line). The match flag takes part
in the line-order check from issue until ``*ctx_unmatch``: for a plain read
when its data is written into its slot, for a write when its B arrives. A
host that takes no responses therefore keeps its contexts busy but never
holds a line.

A host may hold at most ``rd_ctx_cap`` read contexts and ``wr_ctx_cap`` write
contexts of one subchannel. Host traffic, partial writes included, may use
all but ``RdCtxRsv`` read and ``WrCtxRsv`` write contexts, which are kept for
scrub and sparing sequences.

The line layout is chosen at issue from ``rank_i[line[31:30]]``:

=========================================== ================================
Rank state                                  Layout
=========================================== ================================
not failed                                  ``HF_LAYOUT_NORMAL``
failed, spared or line below the watermark  ``HF_LAYOUT_SPARED`` (dev)
failed otherwise                            ``HF_LAYOUT_DEGRADED`` (dev)
=========================================== ================================

The issue path reads write data, runs ``hf_ecc_enc`` (two cycles) and places
the command into AW and W output queues. Issue needs a free output slot,
counted when the command is chosen, so AXI backpressure never stalls the
check stage. One command leaves the scheduler per cycle.

Return path
-----------

``hf_rdbuf`` looks up the slot record written at issue, runs ``hf_ecc_check``
and writes every line into its slot on arrival, with its state. Slots are
released strictly in R arrival order. A released host read joins its host's
ready list, and a released merge read goes to ``hf_rmw``. Lines that need
correction are released as ``HF_LINE_UNCORR`` until the corrector is built.
An AXI error response also gives ``HF_LINE_UNCORR``.

B looks up the write record. A host write or merge write-back gives a
completion, queued per host, with ``HF_ST_MEM_ERR`` for a BRESP other than
OKAY.

``sw_req_o[h]`` is registered and is high when host ``h`` has a read response
or a completion that the buffer can serve in the next grant. A grant in cycle
``c`` gives ``sw_rsp_valid_o`` in cycle ``c + 2``. The buffer frees the read
context when it reads the slot for the response or hands it to the merge
unit, and frees the write context when the completion is sent.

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

Latency budget
--------------

An unloaded read with a zero remainder must reach its first response beat
within 20 cycles of acceptance, not counting the time the memory takes. The
planned stages are:

======================================== ======
Stage                                    Cycles
======================================== ======
Accept into the ingress FIFO, tag check  1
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
Host port response register              1
======================================== ======

That is 17 cycles. The testbench measures the figure (``test-top``,
latency test).

Units still to be built
-----------------------

The corrector takes a line at least every 4 cycles and adds at most 48
cycles. Two Berlekamp-Massey units take lines in turn, and two Chien and
Forney units also take lines in turn, because one Chien search over 80
positions at 10 a cycle needs 8 cycles.

The sparing engine keeps several lines of a rank in flight. Its watermark
advances only over a contiguous run of lines whose write-backs have
completed with OKAY. A line that completes early keeps its line lock until
the watermark has passed it, so every access uses the layout that is
actually stored. An error response leaves the watermark in place and the
line is retried.
