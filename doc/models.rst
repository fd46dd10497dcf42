Protocol models
===============

Two Murphi models check the extent handoff and the request pipeline of one
subchannel before and beside the RTL. They are explicit-state models at the
smallest size at which requests collide, and Rumur explores every state they
can reach. You run them with ``make model``, which calls
``dv/murphi/run.sh``. CI does not run them.

============================ ==================================================
File                         Contents
============================ ==================================================
``dv/murphi/hf_extent.m``    Extent add, release and quiesce messages
``dv/murphi/hf_pipeline.m``  Request pipeline of one subchannel, cycle by cycle
``dv/murphi/run.sh``         Generates, compiles and checks both models
``dv/mk/model.mk``           The ``model`` target
============================ ==================================================

Running the models
------------------

``make model`` needs the Debian package ``rumur`` and a C compiler. The
script stops with a message if either is missing and installs nothing. It
generates each verifier with four threads, compiles it with ``-O2 -mcx16``
and runs it under a limit of 300 s. Outputs and logs go to
``build/murphi``. The target fails on any violated invariant or assertion,
on a deadlock, on a model that runs past the limit and on a missing tool.
``MODEL_THREADS`` and ``MODEL_TIME_LIMIT`` override the thread count and the
limit.

Both models undefine every field that has no meaning in the current state
(the extent of an idle request, the line of a free context). Without this the
state count grows several times over.

Extent model
------------

The model contains software as a command issuer, the extent manager of
``hf_pool_map`` with its command engine and its release engine, one
permission copy per host, and hosts that issue requests. Messages travel on
one-entry channels: commands, command status and release events between
software and the manager, and updates and acknowledgements between the
manager and each copy. A message that arrives in a state that does not
expect it fails an assertion.

A request reads its host's copy, can stall for any number of steps, and is
then checked and given a tracker entry. A live entry completes at memory, or
its memory never answers. A completed entry or an error response waits for
the host to take it, and a host chosen at reset can withhold every response.

The model has 2 hosts, 2 extents and 1 request per host. Extents and hosts
are scalarsets, so Rumur reduces symmetric states.

=========================================== ==================================
Property                                    Kind
=========================================== ==================================
No access to an extent the host does not    Assertion at each memory access
own or share, and no write to a shared
extent
Carried permission never exceeds the copy   Invariant (stale permission
                                            after a revoke)
A copy grants only what the table grants    Invariant
A releasing extent stays closed             Invariant
Only one release drains                     Invariant and assertion
A free extent has no live access            Invariant
Every release ends                          Liveness: a state with no release
                                            running is reachable from every
                                            state
No deadlock                                 Rumur deadlock detection
=========================================== ==================================

A release can time out only while a snapshot entry waits on memory that
never answers. The liveness property therefore fails if a release can be held
up by anything else, such as a response that a host withholds.

The model leaves out two requests per host. At that size the model has about
5.7 million states, and its liveness proof alone runs for several minutes. It
also leaves out the pipeline timing (the pipeline model covers it), tag
timeouts and generations, port reset, shares with fewer than all hosts, and
more than one memory access that never answers at a time.

Pipeline model
--------------

The model contains one subchannel, clocked by a single rule that advances
every register by one cycle. Its sources are two hosts and the patrol
scrubber. Each host has a check stage that holds the permission it read, a
FIFO host queue, and one read and one write context, which stand for the
host's context caps. The scrubber has its own read and write context, which
stand for the contexts kept for write-class sequences.

Line 0 is in an extent that host 0 owns. Line 1 is in an extent that both
hosts share read-only, and the scrubber targets it. Host 0 issues reads,
writes and byte-masked writes (RMW). Host 1 issues reads and writes, and its
requests to line 0 fail the check until the extent is released from host 0
and added to host 1, which software can do once at any time.

In each cycle the model does the following, using the state at the start of
the cycle:

#. A sequence whose read data has arrived issues its write-back, with
   priority over every other source and without a compare.
#. Otherwise the scrubber's first command, then the host queue heads, are
   tried. Any host can have priority in a cycle, which covers every fair
   arbiter. A head that lacks its contexts, is parked, or is a read that
   matches the pending list is passed over.
#. The winner is compared with every context in matching and with the
   command issued in the previous cycle. A conflicting winner parks on the
   lowest-numbered context it matches, a write-class winner also enters the
   pending list, and nothing issues in that cycle.
#. The command issued in the previous cycle is written into the context
   table.
#. At most one R beat and one B response arrive, for any context at AXI.
#. Each host that takes responses sends one (error, then read data, then
   write completion), which frees the context.
#. Parked heads whose context has left matching are released.
#. The check stage checks its carried permission and allocates into the
   queue, or stalls while the queue is full.

Between cycles a host can present a request, which reads its copy as it
enters the check stage, and the scrubber can ask for a pass over its line.
Memory is updated at B and sampled at R. A host write carries a value that
names the host and alternates between two values per host, and a read
records the value of its host's last write to the line when it is accepted.

=========================================== ==================================
Property                                    Kind
=========================================== ==================================
Two accesses to one line overlap at AXI     Assertion at each issue
only if both are reads
A read returns its host's last earlier      Assertion at each R
write, or a write of another host
RMW and scrub hold their line from the      Assertions at write-back issue
first command to B                          and at B
No read overtakes a parked write-class head Invariant
No head waits on a context whose memory     Invariant
access is complete while its host withholds
responses
A pending host head keeps its contexts      Invariant
A sequence read holds its write context     Invariant
No deadlock                                 Rumur deadlock detection
=========================================== ==================================

The model leaves out the following, to stay under five minutes:

* queues deeper than one entry, and the ingress FIFO (a queue depth of two
  gives more than 16 million states),
* more than one context of each kind per source, and the shared context pool,
* response credits for a host that takes responses (it takes one every cycle),
* the return buffer order pointer, the corrector and the response switch,
* tag timeouts and generations, and port reset,
* scrub passes over line 0, and RMW from host 1,
* liveness properties. Rumur's liveness proof at this size did not finish
  within five minutes. Progress is instead checked by the two invariants
  on parked and pending heads and by deadlock detection.

The plan's variant, in which a write context stays in matching until its
completion leaves the host port, is the constant
``WRITE_MATCH_UNTIL_RESPONSE`` in ``hf_pipeline.m``. It must be false in the
shipped model.

Rules of the design
-------------------

These rules were decided while writing the models and apply to the RTL.

Extent manager:

* The command status and the event queue are not ordered with each other.
  The end event of a release can be read before the status that started it,
  and a new release can start before software has read the end event of the
  last one. Software matches events to releases by extent.
* The manager posts the end record of a release only when the event queue
  can take it.
* A release command while another release drains is refused in the command
  status. Adds run while a release drains.
* An add is reported done, and a release takes its snapshot, only after
  every copy has taken the update.
* A releasing entry keeps its owner and share mask until it is freed. A
  release of an extent that is already releasing and closed takes a new
  snapshot of those hosts. An add to a releasing extent is refused.
* The drain timer can end a release only as a timeout. A release that can
  drain completes, whatever responses any host withholds.

Scheduler:

* The compare uses the context table at the start of the cycle and the
  command issued in the previous cycle. A context that leaves matching in a
  cycle is seen by the compare from the next cycle on.
* A write-class sequence is held in matching by its write context, which is
  allocated with its read context at the first command. The read context of
  a sequence never takes part in matching.
* A sequence write-back has priority and is not compared.
* A read head that matches the pending list is passed over each cycle. It
  does not park.
* A write-class head stays in the pending list from its first park until it
  issues, even while it is not parked.
* A head parks on the lowest-numbered context it matches.

Results
-------

Measured with ``make model`` (four threads).

=============== ============ ============== ==========
Model           States       Rules fired    Time (s)
=============== ============ ============== ==========
hf_extent       249,541      1,077,839      5
hf_pipeline     4,838,460    32,482,758     126
=============== ============ ============== ==========

With one thread on one core (``MODEL_THREADS=1``), the same states took 6 s
and 277 s, so ``hf_pipeline`` comes close to the limit of 300 s there.

Counterexamples
---------------

Each counterexample below was found while writing the models, or by a
variant on a copy of a model. The shipped models pass.

============================= ============================================= ====================================
Model or variant              Counterexample                                Outcome
============================= ============================================= ====================================
Extent, first draft           A release with no live entries ends at once.  Status and events are unordered
                              Its done event reaches software before the    (rule above).
                              status that started it.
Extent, first draft           A release times out and software releases     Software counts releases by events.
                              again before reading the timeout event.
Extent, first draft           A second release ends while the end event of  End records wait for room in the
                              the first is still queued.                    event queue.
Extent, revoke does not       Host 1 reads permission rw for its extent,    Fixed in the plan (DR-8). The
clear carried permission      the release revokes the copy, and the         invariant on carried permission
                              request still carries rw into the check.      fails.
Extent, snapshot of every     Host 0 withholds responses. Host 1's extent   Fixed in the plan (DR-9). The
host, left at response        is released while host 0 holds a completed    liveness property fails.
                              read. The release never drains.
Extent, holders taken from    A release times out on an access that never   Holders stay in the entry (rule
the copies                    answers. A second release finds no copy with  above). A free extent has a live
                              permission, takes an empty snapshot and frees access.
                              the extent.
Pipeline, plan's variant      Host 0 withholds responses. It writes line 0  A write leaves matching at its B
(write in matching until      and the B arrives. The extent is released     (R2-1). The invariant on withheld
response)                     (the write's access is complete) and added to responses fails.
                              host 1. Host 1 reads line 0 and parks on host
                              0's write context for good.
Pipeline, no pending list     Hosts 0 and 1 read line 1 one after the       Shows why the pending list is
                              other. The scrub read parks on host 0's read. needed (DR-2).
                              Host 1's read issues while the scrub is
                              pending.
Pipeline, no compare with the The scrub read issues, and in the next cycle  Shows why the compare includes the
previous command              host 0's read of line 1 issues before the     previous command.
                              scrub's context is in the table, while the
                              scrub holds the line.
============================= ============================================= ====================================

To repeat a variant, copy the model, make the change named above, and run
it with ``rumur`` and the C compiler as ``run.sh`` does.

Tests derived from the models
-----------------------------

Each case below comes from a counterexample or a rule above, and the test
that covers it is named in parentheses. A line is one 64 B line address, and
every expected value comes from the reference model.

#. **Release status and event order** (``ext_events``). Release an extent
   with no traffic and read the event queue and the command status in either
   order. Expect one release-done event naming the old owner, then a refusal
   event for each command that the extent's state does not allow.
#. **Release after a timeout** (``ext_timeout_closed``). Release an extent
   whose reads the memory model holds past the release timeout, then release
   it again at once. Expect a timeout event naming the owner and a refusal of
   the second release, because a timed-out extent stays releasing.
#. **Closed extent after memory answers** (``ext_timeout_closed``). As in the
   previous test, let memory answer and release the extent once more. Expect
   the release and an add to be refused, and every host's access to the
   extent refused.
#. **Release during a stalled check** (``ext_stall_dr8``). Fill host 7's
   queue for one subchannel so that its next write waits in the check stage
   with permission rw, then release the extent and add it to host 0. Expect
   an error response to the stalled writes, and host 0's reads to return only
   the writes that were allocated before the revoke.
#. **Release beside a withholding host** (``ext_withhold_dr9``). Host 2
   returns no response credits. Release an extent of host 7 while host 7 has
   traffic on it. Expect a done event within the drain time and no timeout.
   Then release host 2's own extent, whose queued requests cannot issue, and
   expect a timeout naming host 2 and a refusal of every command sent while
   it runs.
#. **Handoff behind withheld completions** (``ext_reassign_r21``). Host 0
   stops returning response credits after writing lines of its extent and
   receiving their B. Release the extent (it must drain) and add it to
   host 1, then read and write those lines from host 1. Expect host 1's
   accesses to finish within 2,000 cycles with host 0's data.
#. **Read burst then write** (``same_line``). One host issues more reads to
   one line than it has read contexts, then a write to the line, then a read.
   Expect every earlier read to return the old data and the last read to
   return the new data, and no AXI write to the line while any of the reads is
   open.
#. **Read storm over a scrub** (``storm_dr2``, and ``make test-subch`` storm).
   Two hosts keep reads in flight to one shared line, and a patrol scrub is
   pointed at it. Expect the scrub read to issue within a bound set by the
   open reads, no host read of the line to issue while the scrub waits in the
   pending list, and the line's data unchanged.
#. **Sequence and next-cycle read** (``make test-subch`` race, and ``make
   formal-order``). Start a scrub or RMW on a line and issue a host read of
   the same line so that it wins arbitration in the cycle after the sequence's
   first command. Expect the read to issue only after the write-back's B and
   to return the written-back data.
#. **RMW against writes** (``same_line``). Host 0 issues a byte-masked write
   to a line, then a full write and a read of the line. Expect the merged line
   to hold the old bytes outside the mask, the read to return the full write,
   and no access to the line between the RMW read and its write-back's B.

Tag generations and the latched port reset request are not in either model.
The containment tests cover them.
