Scilla-HN protocol models
=========================

We check two Murphi models with rumur before the RTL of the home and the pipe
is written. The message model (``model/hn_msg.m``) covers the fabric protocol
between the home, the mirror and the agents. The pipeline model
(``model/hn_pipe.m``) covers ``sch_pipe`` cycle by cycle with its tables. Both
run with ``make model`` (or ``make -C model``), which builds every run in
``build/model`` and fails if any run reports an error or does not finish. The
runs are outside CI.

Message model
-------------

The home, its mirror and three agents share two lines. Every line holds a one
bit value, and a ghost copy of the last written value is kept per line. Every
channel is a FIFO per source, destination and channel, so a DataAck on DAT can
be overtaken by an Inv on SNP, a VictimWB on DAT by a request on REQ, and so
on. The home takes one message per rule and makes the decision that S4 would
make in that rule. It keeps one transaction per line, parks later requests in
arrival order and writes the snoop filter at decision time with the state the
transaction leaves behind. The snoop filter has one set of one way, so the two
lines conflict and every miss of the other line evicts through the eviction
buffer (one entry). A message that the receiving state does not expect is an
error.

The model contains:

* RdShared (Shared grant), RdOwn, Upgrade (served as RdOwn when the requester
  is no longer a sharer), CleanEvict and VictimWB (header-only when clean), sent
  to home and mirror when the grant said mirrored.
* A victim crossing an Inv or Dgd. The owner answers InvAck or DgdAck with
  "victim already sent", and the tracker takes the victim in whichever order
  the two arrive.
* A request from the recorded owner. The tracker waits for the owner's victim.
* A victim that arrives while its own grant still waits for CompAck. It parks
  in the tracker's victim slot and runs when the tracker completes.
* CompAck after every grant, with the line Busy until it arrives.
* Early grant when the mirror is the only copy to invalidate, with the tracker
  held until MirrorAck.
* Mirror fills of Shared lines (the home chooses a fill or a memory read on
  every RdShared hit in Shared), and Fetch on a poisoned home read.
* The mirror's three ordering rules, with the per-source list searched by
  (source, line), oldest first, and a shadow directory with the snoop filter's
  geometry (one entry).
* Turning mirroring off with Stop, and failover with the snoop filter walk and
  Handover.
* AMO as a home read-modify-write that recalls every copy, the requester's own
  copy included, and sends HomeWrite to the mirror.

Properties checked:

* One writer or any number of readers per line.
* Every valid agent copy holds the last written value, and an AMO reads it.
* With every channel empty and nothing open, home memory holds the last
  written value of every line that no agent owns.
* Under the same condition, with mirroring on, the mirror copy equals the home
  copy for every line that no agent owns and that is not poisoned at home.
* The promoted mirror holds the last written value of every line.
* Progress. From every reachable state a state with every channel empty, no
  tracker, eviction entry or parked request, and no request open at any agent
  can be reached (a rumur ``liveness`` property). A deadlock fails this too.

Runs
~~~~

The full model with three agents runs well past five minutes, so ``make
model`` checks it in three runs with feature switches set by the Makefile, and
every run bounds the scenario. Each agent has at most one request open over
both lines, and the agents together issue at most three requests in a run
(``REQUEST_BUDGET``). Stores, evictions and every fabric reordering are not
bounded. Three requests are enough for the worked timeline of the
requirements (three agents taking ownership of one line in turn while the
mirror lags), for a victim crossing an Inv and for an eviction of an owned
line by the other line's miss.

.. list-table::
   :header-rows: 1

   * - Run
     - Features
     - States
     - Time (2 cores)
     - Result
   * - ``msg_core``
     - requests, victims, fills, early grant, eviction
     - 1,282,179
     - 410 s (1 thread)
     - no error
   * - ``msg_amo``
     - as ``msg_core`` plus AMO and one poisoned home read
     - over 5,320,000
     - stopped at 689 s
     - did not finish, fails
   * - ``msg_modes``
     - as ``msg_core`` plus Stop and failover
     - over 7,540,000
     - timed out at 1,200 s (2 threads)
     - did not finish, fails

All three were measured with ``make model`` (``msg_core`` and ``msg_amo`` side
by side with one thread each, ``msg_modes`` alone with two). The exploration
of ``msg_core`` ends after about 190 s, and the liveness pass takes the rest.
No invariant or unexpected message was reported by any run before it ended,
but a run that does not finish is not a pass. ``msg_core`` is also past the
five-minute budget. The next cut is a request budget of two for the AMO and
mode runs, or two agents besides the one that triggers the mode change, and
either would have to be listed here as left out.

Left out
~~~~~~~~

* Direct transfer (InvFwd and DgdFwd). The state count did not allow it, so
  the rule that forwarded dirty data carries M and must be written back by the
  requester is not checked here.
* Tainted sets and their broadcast Inv.
* RdIO and WrIO. AMO stands in for the recall and home write they share.
* Retry lists, RetryGrant and reservations. A Retry ends the request and the
  agent may send it again. The pipe model covers the retry causes.
* Credits, the window of 32 records and the data pool bound. Channels are
  unbounded in effect (an overflow of the model's FIFO is an error).
* The separate DAT transfer of HomeWrite data. The record carries the value.
* A poisoned mirror copy, and so FillFail. At most one home read is poisoned.
* The data buffer. The rule that a poisoned read frees its buffer line before
  Fetch is not represented.
* Turning mirroring on again.
* After Handover the promoted mirror is checked, but it does not serve
  requests.

Pipeline model
--------------

The pipeline model steps ``sch_pipe`` one clock per rule. The rule's
parameters choose the cycle's new header (source, line and kind), an open
tracker that completes and whether the eviction entry completes. Two sources
send RdOwn and CleanEvict headers for three lines. Lines 0 and 1 share set 0,
line 2 is in set 1, and both sets sit in one bank, so the posted write buffer
can hold the other set's row. Each set has one way. There are two trackers,
one eviction entry, two header slots (headers in the pipe or parked) and one
park entry.

The model contains exactly the plan's stalls and bypasses:

* S1 notes every open tracker, the eviction entry, every parked header and
  every older header in S2 to S4 for its line. Tracker and eviction
  completions clear those notes in S1 to S3, and each S4 outcome is forwarded
  (a header that allocated becomes its tracker, a parked header stays, any
  other outcome is dropped). In S4 a RdOwn parks if any noted holder still
  exists, and is decided as unmatched otherwise.
* The S4 row of set s is forwarded to headers in S1 to S3 for set s. A header
  in S2 waits one cycle when the header in S3 is for the same set.
* The bank's one-row write buffer drains when S1 does not read the bank. S1
  stalls for one cycle when S4 must post a row while the buffer holds the
  other set's row.
* A completion wakes the head of its line's park list, which goes back to S0
  ahead of new headers. If the head does not allocate, the next head wakes.
* Retry when trackers, park entries, unpinned ways or the eviction entry run
  out. A CleanEvict never parks and clears its sender's bit in S4.

Properties checked:

* Arrival order. A RdOwn that allocates a tracker has no older RdOwn for its
  line still in the pipe or parked.
* No lost update. The snoop filter image (the write buffer over the RAM) agrees
  with a ghost directory updated by every S4 decision.
* An open tracker's line stays in its way, and a way pinned by an open tracker
  is never chosen as a victim (an assertion at the eviction).
* No orphaned parked header. A non-empty park list always has an open tracker,
  an eviction entry or a woken header of its line in flight.
* Progress. From every state the pipe can drain (``liveness``).

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time
     - Result
   * - ``pipe``
     - 90,463
     - 60 s (1 thread)
     - no error

This run was made with the same model and settings before the Makefile
existed. ``make model`` stops at the first failing message run, so it has not
reached the pipe run yet.

With three header slots and two park entries the run passed 1.6 million
states after 509 s without finishing, so the shipped size has two header
slots. To see that the checks can fail, two deliberate test bugs were applied
to copies of the model in ``build/model`` (they are not part of the project).

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Result
   * - S4 outcome of an older header is not forwarded (the note of the older
       header stays set)
     - caught, "no orphaned parked header"
   * - The same-set wait in S2 is removed
     - not caught, see the decisions below

Left out of the pipe model: RdShared and sharer sets (every request is an
RdOwn that leaves its source as the only holder), ECC and tainted ways, the
pseudo-LRU and class order (one way per set), the retry list, the internal
walk, and the tracker's own progress (completion is a free choice).

Decisions where the plan is silent
----------------------------------

These were made while writing the models, and the RTL should follow them.

1. A woken park-list head notes only holders older than itself by arrival. It
   does not note the parked headers behind it, or it would park behind its own
   followers.
2. A park list wakes its head only when no earlier woken head of that line is
   still in flight. A woken head that is retried wakes the next head when the
   line has no open tracker or eviction entry.
3. A parked header is inserted in its line's list by arrival order, not
   appended, because a woken head can re-enter the pipe behind a newer header
   of the same line.
4. The tracker writes captured owner data to home memory at once, so home
   memory is current whenever no agent owns the line.
5. A Dgd answered with "victim already sent" leaves the old owner in the
   sharer vector written at decision time. The bit is stale but harmless (a
   later Inv is answered with InvAck), because no tracker writes the snoop
   filter at completion.
6. For an ownership grant of a mirrored line the home sends the Inv record at
   decision time and the Grant record when the grant leaves. For RdOwn with
   an owner Z the order is OwnerSnoop(Z), Inv, Grant.
7. The home sends Stop only when no open tracker or eviction entry still owes
   a record. Transactions decided after the drain starts send no records and
   mark their grants and snoops as not mirrored.
8. Handover takes any victim that its shadow entry still waits for before the
   mirror promotes (as rule 3 does for other records). This came from working
   the failover through by hand while writing the model, not from a
   counterexample: after the walk, a line whose victim the home has already
   absorbed can still have its victim copy in the fabric to the mirror.
9. With a same-cycle forward of the S4 row and pins into S3, the same-set wait
   in S2 is not needed for correctness in the model (the second deliberate
   test bug above was not caught). It stays in the plan, because the RTL
   registers S3's inputs and cannot take this cycle's S4 result.

Counterexamples
---------------

No run has reported a protocol counterexample so far, so no directed case was
written from the models. The only traces seen were model artefacts: a
deadlock report in a state where the request budget was spent and everything
had drained (deadlock detection is now left to the liveness property), and
the planted faults above.
