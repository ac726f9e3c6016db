Pipeline model
==============

The pipeline model (``model/hn_pipe.m``) is a Murphi description of ``sch_pipe``
that the model checker explores exhaustively. One rule firing is one clock
cycle of S0 to S4. Every header carries what the RTL carries: the same-line
holder bits that S1 notes (open trackers, eviction entries, a non-empty park
list), the SF row it read, and from S3 on its hit, way and victim. Tracker and
eviction completions and the S4 outcome of older headers update those bits and
rows in S1 to S3, and S4 decides from them alone. Separate ghost state records
what the pipe should have done, and the checks compare the two.

Run it with ``make -C model pipe``. The verifier exits non-zero on any failed
check or deadlock.

What is modelled
----------------

Each cycle a source may offer one new header (RdShared, RdOwn or CleanEvict),
a tracker or an eviction entry may complete at any time after it was opened,
and S3 chooses any allowed victim. Everything else follows the pipeline rules
step by step:

* S0 takes woken park heads first, then new headers. A read takes a tracker
  credit in S0, and a read that finds none is answered with Retry there.
* S1 captures the holder bits and the row, from the posted buffer when it holds
  the set. A header in S2 whose older same-set neighbour is in S3 waits one
  cycle. S1 stalls for one cycle when S4 writes a bank whose buffer holds
  another set, and the buffer drains in every cycle S1 does not read its bank.
* S3 picks a victim among unpinned ways: invalid first, then the lowest sharer
  count, then any (pseudo-LRU is left nondeterministic).
* S4 parks, retries, allocates or answers, writes the row into the posted
  buffer with the state the transaction leaves behind, and forwards the result.

A source keeps at most one read open and sends CleanEvict only for a line the
directory records it as sharing.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Parameter
     - Model
     - Design
   * - Sources
     - 2
     - 32 agents
   * - Lines, sets, banks, ways
     - 2 lines, 1 set, 1 bank, 1 way
     - 2,048 sets in 8 banks, 16 ways
   * - Trackers
     - 2
     - 64
   * - Eviction entries
     - 1
     - 8
   * - Park entries
     - 2
     - 32

Sources and trackers are symmetric (scalarsets), which the checker uses to
merge equivalent states.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - How
   * - Same-line requests allocate in arrival order
     - Each read gets an arrival number per line in S0. At allocation no older
       read of the line may still wait in the pipe or a park list. Retried
       reads have left and are skipped.
   * - No SF update is lost
     - A ghost directory per line is updated at every S4 decision from its own
       previous value. The SF row seen through the posted buffer, or the
       eviction entry holding the line, must equal it after every cycle.
   * - No orphaned parked header
     - The head of every park list either has an open tracker or eviction
       entry for its line, or is woken and on its way through S0 to S4.
   * - No eviction of a pinned way
     - Asserted in S4 when a miss takes a way, and every open tracker must find
       its line in its way after every cycle.
   * - One holder per line
     - Never two trackers, or a tracker and an eviction entry, for one line.
       Asserted again at every allocation.
   * - Tracker credits
     - Reads in the pipe never hold more credits than there are free trackers.
   * - No deadlock
     - The checker's deadlock search (``stuck``): every reachable state has an
       enabled rule. Sources may stop offering headers at any time.

Result
------

``make -C model pipe`` explores 179,085 states (647,980 rules fired) and
finds no error in about 8 s on 2 threads, after about 20 s to compile.

To show that the checks can fail, deliberate test bugs were applied to copies
of the model in the build folder. They are not part of the product.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Result
   * - No forward of a new eviction entry to headers of the victim line
     - SF image check fails
   * - No forward of an older header's new tracker
     - second tracker for a line
   * - Park list not matched in S4
     - allocation out of arrival order
   * - Completing holder still counted in S4
     - not caught (see below)
   * - No same-set wait in S2
     - not caught at this size (one way)
   * - Woken head allocates past a new holder
     - not caught at this size

Rules the model adds to the plan
--------------------------------

The first run of the pipeline rules as written failed. A header whose line
becomes the victim of an older header's S4 (the line moves into a new eviction
entry) had passed S1 without seeing that entry, and the plan forwards S4
outcomes only to headers of the same line. A CleanEvict of the victim line then
cleared nothing and its update was lost. A read of the victim line would be
decided as unmatched and open a tracker beside the eviction entry. The directed
case ``model_pipe_victim_forward`` gives the sequence. The fix is that the S4
forward also names the victim line and its eviction entry, and headers of that
line in S1 to S3 take the entry as a holder.

The other rules below fill gaps the plan leaves open. The model implements
them, and the RTL must too.

1. A tracker or eviction entry whose completion pulse is in the current cycle
   counts as gone for the header in S4, and the wake of its park list happens
   after the S4 park in the same cycle, so a header that parks in that cycle
   (behind other parked headers of the line) is still woken in turn.
2. A woken head keeps its park entry until it leaves S4. Until then the rest of
   its list has no holder, and a new header of the line parks behind it,
   because the list is still non-empty.
3. A woken head that finds a new holder in S4 (the line was evicted while it
   travelled) parks again at the front of the list, ahead of the rest.
4. A woken head retried in S0 for want of a tracker credit, or in S4, leaves its
   list, and the next head wakes.
5. An S4 outcome is forwarded to S1 as well as to S2 and S3. The model takes
   this as S1 capturing its holder bits and row after the cycle's S4 write.
6. A finished eviction entry takes effect before the S4 decision of its cycle,
   so a read of its line in S4 that cycle is decided as a miss.
7. A CleanEvict clears its sender in the SF way and in any eviction entry that
   its holder bits name, and a way left with no sharers is written invalid.

What the model leaves out
-------------------------

* Upgrade, VictimWB, RdIO, WrIO and AMO. VictimWB never parks, so it does not
  change the park rules, but its parked-victim slot is not checked.
* RetryGrant, reservations and the retry list. A retried read simply leaves.
* Internal walk and eviction jobs in S0, and how an eviction entry does its
  back-invalidation. Entries complete at any time.
* Snoops, data, the mirror, SECDED and tainted sets.
* Liveness beyond deadlock: a header that is retried or stalled forever is not
  reported.

The model was also run with 3 lines in one set of 2 ways and with 3 lines in
2 sets of one way sharing one bank. Neither finished within five minutes on
2 threads (each had explored over 4 million states without an error when it
was stopped, which is not a pass), so the victim choice among several ways (design review finding 7)
and the posted-buffer stall between two sets are not yet checked by this
model, and the same-set wait rule is untested here.
