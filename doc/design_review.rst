====================
Design review
====================

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. Rows 1 to 15 come from the first review, rows 16 to
21 from a second review of the revised plan, rows 22 to 24 from a review of
the retry-list change below, and rows 25 to 28 from a review of the changes
that closed the release (see `Review of the closure changes`_). Every fix is
in "Scilla-HN architecture" and, where
it can be seen at the ports, in "Scilla-HN interface".

The retry-list change came from a measurement. With every agent keeping 8
requests open, the built slice granted 0.408 lines per cycle against the 0.45
target (``make test``, ``top/throughput``). Every read that found no tracker was
answered Retry at S0 and resent after its RetryGrant, so the REQ link carried
each read twice, plus the CleanEvicts that row 11's budget left out. The plan was
changed so that the retry list keeps whole headers and replays them into S0 on a
tracker reservation, with no fabric message, and Retry remains only for
refusals in S4. One reviewer then read the requirements, the changed plan and
the specification as built, and reported rows 22 to 24.

The status column gives the result of each covering test, run on its own on the
design as it stands: top-level tests with ``dv/top/run_top.py --only`` on the
testbench build that the test names, unit tests with the unit test runner's
simulator hook, and the named model runs with ``make -C model``. The mirroring,
atomics, direct-transfer and failover tests run in the default build (``def64``
and ``def256``) with every check on. A run that was not repeated for this table
says so. Failing tests are listed in ``dv/known_issues.txt``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 16 12

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - 1
     - A header parks in S4 behind a holder that no longer needs the line: an
       older header of the line that was retried or answered without a
       tracker (CleanEvict then RdOwn back to back), a tracker that completed
       between the header's S1 and S4, or an eviction entry. Nothing wakes it
       and the line hangs.
     - deadlock
     - Holders are checked again in S4, with completions and older S4
       outcomes forwarded to S1 to S3. A header with no holder left is
       decided as unmatched. Eviction entries wake their park lists.
     - pipeline model (``make model``); unit tests ``sch_pipe/pipe_same_line``
       (the retried older header and the tracker completing before S4),
       ``sch_pipe/pipe_same_set`` (a request for a line in the eviction
       buffer), ``sch_pipe/pipe_random_s1`` to ``s3``
     - ``pipe_core`` and ``pipe_sets`` pass at their small sizes; the five
       unit tests pass
   * - 2
     - A RetryGrant reserves a tracker for a resend that then parks or is
       retried again, and the reservation is never released. After 64 such
       events every request is retried for ever. A Retry caused by a full
       eviction buffer is never granted, because only tracker frees trigger
       grants.
     - deadlock
     - A reservation belongs to one agent and transaction and is released
       when the resend does not allocate or does not arrive in time. Grants
       are issued whenever an unreserved tracker is free.
     - top-level ``retry_storm`` (all trackers busy, hot-line stores) and
       ``retry_evict_full`` (a miss refused for a full eviction buffer while
       no tracker frees)
     - both pass. In ``retry_evict_full`` the ninth miss is answered Retry
       with all 8 eviction entries waiting for held InvAcks, gets its
       RetryGrant 2 cycles later, and completes once the answers are
       released
   * - 3
     - Z's victim of a mirrored line reaches the home and the line goes
       Unowned. A Fill or Fetch of the line, or another line taking its way,
       reaches the mirror before Z's victim copy. The mirror serves stale data
       or keeps a stale copy.
     - data corruption
     - Ordering rule 3: a record that changes or reads a line whose shadow
       entry names Z first takes Z's victim.
     - message model ``msg_core``; ``mirror_victim_held_in_fabric``
     - ``msg_core`` passes; test passes
   * - 4
     - Z's victim crosses an Inv. The mirror writes the victim on arrival,
       then the OwnerSnoop waits for a writeback from Z that never comes.
       MirrorAcks stop and both slices hang.
     - deadlock
     - Ordering rule 2: an OwnerSnoop finishes at once when the shadow entry
       no longer names Z.
     - message model ``msg_core``; ``mirror_victim_crosses_inv``
     - ``msg_core`` passes; test passes
   * - 5
     - A grant on RSP overtakes an earlier snoop on SNP at an agent, so the
       agent's victim sits ahead of the snoop's writeback in its mirror
       queue. With FIFO source queues and a 16-entry victim side table, 17
       such victims deadlock the mirror and then the home.
     - deadlock
     - Source queues are kept in arrival order by an age matrix over the
       descriptor pool, from which the engine takes any entry by source and
       line. The side table is gone.
     - message model ``msg_chain`` and ``msg_one_line`` (worked timeline); ``mirror_worked_timeline``, ``mirror_early_victims``, ``mirror_early_victims_s802``, ``mirror_soak_stream_delayed``
     - ``msg_chain`` and ``msg_one_line`` pass; the four tests pass (15
       early victims wait ahead of the InvWB, as many as the window allows)
   * - 6
     - Victims of lines granted long ago were not counted in the mirror data
       pool's bound, so the pool could fill and block DAT in for both roles.
     - deadlock
     - Such victims are written on arrival and drain through memory. Only
       writebacks waiting for a record (at most 48) stay, so 64 lines
       suffice.
     - unit test ``sch_min/pool_bound``; ``mirror_soak_memory_starved``,
       ``random_mirror_mem_slow``, ``random_mirror_starve_bound``
     - ``sch_min/pool_bound`` passes: with the pool at its bound every early
       copy is held, DAT in waits and no copy is dropped.
       ``random_mirror_mem_slow`` and ``random_mirror_starve_bound`` pass.
       ``mirror_soak_memory_starved`` fails its request bound of 20,000
       cycles by load (an AMO open past it in this run), a listed known
       issue. DAT in waited for a credit up to 1,019 cycles in a row in that
       run, 217 in ``random_mirror_mem_slow`` and 17 in
       ``random_mirror_starve_bound``, and both passing runs end with every
       mirror copy equal to the model
   * - 7
     - RdOwn of a line pins way 3 in S4 while a miss of the same set in S3
       picks way 3 from the forwarded row without the new pin. The line is
       evicted with an open tracker and two agents write it.
     - data corruption
     - The S4 forward carries the pinned way, and a same-set header waits one
       cycle in S2.
     - pipeline model; unit test ``sch_pipe/pipe_same_set``
     - unit test passes; the model runs with one way per set, so it does not check this case
   * - 8
     - Mirroring is turned off, failover ends or the partner is reset while
       trackers wait for MirrorAcks or a Fill. Their lines stay Busy for
       ever.
     - hang
     - Turning off is a drain with a Stop record. Software can abort a drain
       that the partner does not answer, which completes the awaited acks and
       turns Fetches into home reads. A Fill whose record had not left becomes
       a home read at once, and one whose record had left waits at most
       ``MIRROR_TIMEOUT`` cycles for its CompAck or a FillFail before it does.
     - ``mirror_off_mid_traffic``, ``mirror_abort_answers_held``,
       ``mirror_partner_reset``, ``mirror_partner_reset_s0``,
       ``mirror_reset_s0``, ``mirror_reset_s1``; for failover
       ``failover_mid_traffic``, ``failover_abort_partner_reset`` and
       ``failover_home_reset``; for Fills at an abort
       ``mirror_abort_fill_served``, ``mirror_abort_fill_reset``,
       ``mirror_abort_fill_unsent``, ``mirror_abort_fill_fail``,
       ``failover_abort_fill`` and ``random_mirror_abort_fills``; soaks of
       mixed traffic ``random_mirror_mixed_abort``,
       ``random_mirror_mixed_partner_reset`` and ``random_failover_mixed``
     - all pass. In ``failover_abort_partner_reset`` the records to the
       partner are held, the abort ends the failover drain without a
       handover, and 163 requests retried in the drain are then served by
       the old home
   * - 9
     - A double-bit error in an SF entry loses an Exclusive owner. A later
       RdOwn misses and grants the line to a second writer.
     - data corruption
     - The way is pinned out of use and its set tainted. A miss in a tainted
       set snoops all agents before it is granted.
     - unit test ``sch_sf/sf_ecc_double_excl``; top-level ``ecc_double_excl``, ``mirror_tainted_owner``, ``mirror_tainted_rdshared``
     - the unit test and ``ecc_double_excl`` pass in the minimal build;
       ``mirror_tainted_owner`` passes with mirroring on. It first hung,
       because the Inv record of the tainted miss waited at the mirror for a
       VictimWB of the lost owner, which answers with an InvWB; ordering rule 3
       now takes any writeback copy of the named owner.
       ``mirror_tainted_rdshared`` passes with mirroring on. It first failed,
       because a tainted RdShared sent no record, so the lost owner's InvWB
       copy aged out at the mirror and the next Fill record of the line waited
       for it. That read now sends a HomeWrite, as a tainted RdIO does
   * - 10
     - A slice reset in mid-traffic empties the SF while agents still hold M
       lines of its range.
     - data corruption
     - The reset is defined only together with a reset or flush of the
       agents' copies of the slice's lines.
     - top-level ``reset_traffic``, ``reset_traffic_s401`` and ``first_cycle``
     - pass
   * - 11
     - With more requests open than trackers every read is retried once. A
       header used a pipe slot to learn that, and the reserved tracker idles
       for a fabric round trip.
     - throughput
     - S0 takes tracker credits and answers Retry without a pipe slot. The
       budget with every read retried once is 0.454 lines per cycle at
       F = 20.
     - top-level ``throughput`` with agents oversubscribing the trackers;
       ``throughput_mirror`` with mirroring on
     - the fix measured 0.408 lines per cycle and was replaced by the retry
       list (rows 22 to 24), with which ``throughput`` passes at 0.497 and
       ``throughput_two_open`` at 0.494 (minimal build), and
       ``throughput_mirror`` at 0.496 and ``throughput_mirror_two_open`` at
       0.493 (default build, mirroring on)
   * - 12
     - S1 stalling on every S4 write to its bank caps the pipe at 0.889
       headers per cycle, below the 0.9 needed for reads plus CleanEvicts.
     - throughput
     - A one-row posted write buffer per bank, forwarded to lookups.
     - unit test ``sch_sf/sf_bank_conflict``; top-level ``throughput``
     - both pass
   * - 13
     - With agents dropping Shared lines silently the SF fills and every miss
       evicts. Eight eviction entries of 2F + 5 cycles each cap throughput at
       0.18 lines per cycle at F = 20.
     - throughput
     - Agents never drop lines silently, so evictions come only from set
       conflicts. The eviction buffer keeps its 8 entries.
     - top-level ``random_sf_evict`` and ``throughput``
     - both pass
   * - 14
     - Mirror fills of Unowned lines send a nearby agent's read miss to the
       partner, so no AR is issued within 6 cycles and the tracker is held
       longer.
     - latency target
     - Fills only for RdShared that hits the SF in Shared.
     - top-level ``latency``
     - passes with mirroring off (6 cycles); ``mirror_latency`` with
       mirroring on, fills on and nearby requesters measures 6 cycles and no
       Fill
   * - 15
     - S3 needs sixteen 32-bit popcounts and a four-level minimum tree, about
       3.2 ns against 2.5, and AR has no slack for an extra stage.
     - timing
     - A 2-bit sharer class is stored in each entry so victim choice is a
       priority pick. AR may launch speculatively from S3 if a stage must be
       split.
     - ``make synth``, ``make pnr``; top-level ``latency``
     - ``latency`` passes (6 cycles to AR). ``make synth`` meets the clock by
       the layout estimate (+17.5 ps, worst path in ingress), and the snoop
       filter laid out alone at 256 sets meets it at both corners (+110.8 ps
       at the slow one, after its victim pick was changed to compare
       precomputed ranks)
   * - 16
     - With direct transfer, owner Z holds the line dirty and gets InvFwd for
       a line that is not mirrored. It answers the home header-only and
       forwards the data with state E. The requester later drops the line
       with a header-only victim and the write is lost.
     - data corruption
     - Forwarded data of a dirty line whose writeback did not reach memory
       carries M. The requester installs Modified and writes it back.
     - ``dct_dirty_forward_writeback``
     - passes
   * - 17
     - S4 evicts an owned mirrored line and gives its way to a new line. If
       the new line's Inv or Grant record reaches the mirror before the
       victim's OwnerSnoop, rule 3 holds it for a VictimWB of the old owner
       that is never sent, and the stream stops.
     - deadlock
     - The evicted line's OwnerSnoop is queued in the same S4 dispatch, ahead
       of any record of the line taking the way.
     - message model ``msg_core`` (eviction of an owned line); ``mirror_evict_owned_way_reuse``
     - ``msg_core`` passes; test passes
   * - 18
     - RdOwn of a mirrored line reads memory and queues the Grant record in
       S4. The read comes back poisoned and the Fetch follows the Grant. The
       shadow entry now names the requester, so rule 3 holds the Fetch for a
       victim from an agent that has not received the line.
     - deadlock
     - The Grant record is queued only when the home holds good data, so a
       Fetch comes before it. The OwnAck still follows the record.
     - message model ``msg_amo`` (one poisoned home read); ``mirror_poison_rdown_recovery``, ``mirror_poison_time``
     - ``msg_amo`` passes; both tests pass (recovery within 116 cycles of the
       poisoned beat)
   * - 19
     - A RdShared misses in a tainted set and sends Dgd to all agents. The
       owner of the lost entry keeps a Shared copy that the new entry does
       not list. A later RdOwn does not invalidate it, and the agent reads
       stale data.
     - data corruption
     - A miss in a tainted set that allocates always sends Inv to all 32
       agents, so the new entry lists every remaining holder. A RdShared
       then grants Shared to the requester alone.
     - top-level ``tainted_rdshared``; unit test ``sch_pipe/pipe_tainted``
     - both pass
   * - 20
     - A poisoned read keeps its buffer line and sends a Fetch. The recovery
       data arrives on DAT in into a line outside the 56-line cap, so a
       burst of recoveries takes the lines held back for reads and victims,
       and DAT in stalls behind lines that need DAT in to drain.
     - deadlock
     - The poisoned read frees its line and sends the Fetch only after
       taking a line that counts toward the 56-line cap. Beat 0 of a victim
       waits in a per-agent staging entry, and the victim takes a line only
       at beat 1, with a last free line kept for it while it waits.
     - ``dbuf_poison_recovery_burst``
     - passes
   * - 21
     - An agent issues WrIO (or AMO or RdIO) to a line it holds M. The home
       sees a request from the recorded owner and waits for a VictimWB that
       the agent never sends. The line hangs.
     - hang
     - Only RdShared, RdOwn and Upgrade from the recorded owner wait for its
       victim. AMO, RdIO and WrIO snoop the owner, and a crossing victim is
       covered by the victim-already-sent answer.
     - top-level ``io_from_owner``, ``amo_from_owner``
     - ``io_from_owner`` passes (RdIO and WrIO); ``amo_from_owner`` passes
   * - 22
     - Under full load a tracker completes and wakes a parked RdOwn of a hot
       line, but the freed tracker is reserved for the oldest held header of
       another line. The woken head finds no tracker. It either blocks S0, and
       with it every replay, until all trackers sit reserved and idle, or it is
       retried, and its resend parks and is woken into the same state for as
       long as the load lasts.
     - hang or starvation
     - A tracker that completes with a non-empty park list is kept for its
       woken head, and a head woken by an eviction entry takes the next free
       tracker before the list. Only trackers freed with an empty park list
       feed list reservations. A woken head without a credit lets the other
       sources of S0 pass.
     - top-level ``hot_full_load`` (32 agents, 8 open each, hot lines among
       random misses, progress timeout armed); pipeline checker; unit test
       ``sch_pipe/pipe_retry``
     - ``sch_pipe/pipe_retry`` passes. ``hot_full_load``, ``_s304`` and
       ``_256`` pass: every request within its bound, no tracker timeout, and
       at most 60, 62 and 64 trackers seen open
   * - 23
     - A resend after RetryGrant arrives while the list is not empty and is
       held like a new request. Its own list entry is still there, so the
       agent's 8 slots overflow into another agent's or the resend is dropped,
       and the reserved tracker idles until the reservation timeout removes a
       request that was in fact received.
     - lost request
     - A resend whose reservation is live for its agent and transaction goes
       straight to S0 on it and is never held.
     - unit tests ``sch_ingress/refuse_replay`` and
       ``sch_ingress/retry_random``; top-level ``retry_mix`` (full park list
       refusals and held headers for one agent at its limit of 8)
     - unit tests pass. ``retry_mix``, ``_s302`` and ``_s303`` pass: 20 to
       24 resends arrive after the hot lines are released, with up to 62 or
       63 trackers open at one of them, and no ``RSV_TIMEOUT`` or
       ``TRK_TIMEOUT`` is logged
   * - 24
     - An RdOwn held in the list when failover starts is replayed after the
       handover straight into S0, skipping the range check. The emptied SF
       misses, and the old home grants E from its failing memory while the new
       home has granted the line to another writer.
     - data corruption
     - At the start of the drain every held header is answered Retry, replays
       and RetryGrants stop until the handover is done, and every replay
       passes the range check.
     - ``failover_retry_list`` (failover in mid-traffic with requests held in
       the retry list); unit tests ``sch_ingress/drain_held``,
       ``sch_ingress/drain_resend``, ``sch_ingress/drain_grant`` and
       ``sch_ingress/handover_held``
     - unit tests pass. ``failover_retry_list`` passes: with 64 trackers
       busy the held RdOwn gets Retry, with the other 23 held requests,
       while at least 56 trackers are still busy (seed 602). The old home
       does not read its line again, and the RdOwn then sees RetryGrant and
       ``WRONG_HOME`` from the old home and OwnAck with the last value from
       the new home.
       ``failover_retry_list_s1``, ``failover_mid_traffic``, its ``_s1`` and
       ``failover_random_s1`` to ``_s3`` pass, with 108 to 155 requests that
       arrived before the start answered Retry in the drain

Review of the closure changes
=============================

Before the release the mirror receiver ran one job every four cycles, one
blocked mirror request held up the requests behind it in the memory master, a
failover started at both slices of a pair was left undefined, and a shadow
row's owned bits sat under one parity bit. The plan was changed for each: a
pipelined ordering engine in the receiver, each memory class issuing its oldest
request whose line is free, a rule for failover at both slices, and SECDED over
the owned bits. One reviewer read the requirements and the changed plan and
reported rows 25 to 28. The status column was filled in the same way as above,
on the RTL as it landed with those changes.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 16 12

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - 25
     - A poisoned home read of a mirrored line sends Fetch. Under ordering
       rule 3 the Fetch takes the old owner's VictimWB, whose mirror write is
       queued in the memory master but not yet on AW, and the mirror read goes
       at home priority. If only a write on AXI counted as open, the read
       would reach memory first and return the copy from before the victim,
       so the requester and the home copy would get stale data.
     - data corruption
     - A write is open from the cycle the memory master accepts it until its
       B, in either class, and a read of its line waits for it. The receiver
       issues a Fill or Fetch only once every write of its line taken from
       the pool has been accepted.
     - top-level ``mirror_poison_victim_pool`` and
       ``failover_poison_victim_pool`` (mirror writes held at AW, in normal
       operation and in a failover drain); unit tests
       ``sch_mem/mem_read_unissued_write`` and ``sch_min/read_behind_write``
     - all four pass. The requester and the home copy get the victim's data
   * - 26
     - Slice B starts failover 300 cycles before slice A, whose id is lower.
       B's drain ends, B sends Handover and redirects its range to A. The
       Handover reaches A while A's own failover runs, so A completes and
       does not promote B's range, and B's range is left with no home.
       Crossing Handovers fail the same way.
     - lost range
     - Handover is answered: the mirror accepts it with its MirrorAck once
       promoted, or refuses it with HandoverRefused while its own failover
       runs and its id is the lower. The old home keeps its range, answering
       Retry, until the answer, and a refused home serves its range again. A
       slice that accepts its partner's Handover during its own failover
       ends its own as a refused start first.
     - top-level ``failover_both_same_cycle``, ``failover_both_skew``,
       ``failover_both_skew_low_first``, ``failover_both_skew_drain``,
       ``failover_both_skew_drain_low_first`` and ``failover_both_crossing``;
       unit tests ``sch_mout/failover_accept``, ``failover_refuse``,
       ``failover_yield``, ``failover_yield_late``,
       ``sch_min/handover_accept``, ``handover_refuse``,
       ``handover_yield``; pair model runs ``pair_both`` and ``pair_abort``
     - all six pass: slice 0's failover is done, slice 1 ends its own as a
       refused start and is home for both ranges, and every load value and
       both ranges' final images match the reference model. The unit tests pass, and ``pair_both`` and
       ``pair_abort`` pass (``make model``)
   * - 27
     - In a pipelined engine, job 1 takes descriptor d1 of a source in its
       action while job 2, on another line of the same source, searches the
       pool in the same cycle and sees the list as it was. Job 2 then writes
       through the freed d1, the list breaks and the stream later waits for a
       copy it cannot find. Read slots and free-line counts have the same gap.
     - hang
     - A job whose search found the copy taken by the job just ahead starts
       again in order. Read slots, free lines and the write state are read in
       the action stage, and a read treats the line of the last take as
       still queued.
     - unit tests ``sch_min/same_source_takes`` and
       ``sch_min/reads_pool_short``; checker assertion ``a_take_fresh``
     - both pass
   * - 28
     - The budget assumed one record a cycle, but Inv and Grant of one
       dispatch share a set, and holding a same-set job until the one ahead
       has left gives 5 to 6 cycles a pair, about 0.17 store misses a cycle.
       An OwnerSnoop also waits at the head for the owner's writeback and
       stops the stream.
     - throughput
     - The row written by the job ahead is forwarded to a same-set job, so
       Inv and Grant go through on consecutive cycles. The OwnerSnoop wait is
       inherent in replaying the home's stream in order and stays.
     - unit tests ``sch_min/stream_rate`` and ``sch_min/inv_grant_pairs``;
       top-level ``throughput_store_mirror`` and ``throughput_store``
     - both unit tests pass: 448 records of different sets retire in 448
       cycles and 416 Inv and Grant records in 416. Random store misses give
       0.211 store-miss lines per cycle with mirroring on and 0.235 with
       it off


Corner cases
============

The requirements name five corner cases. Each has a top-level test that fails
on a wrong value, a hang or a broken rule at the ports, run in the same way as
the tests above.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Corner case
     - Test
     - Status
   * - The worked timeline: three agents take turns writing and reading one
       line while the mirror lags
     - ``mirror_worked_timeline``; message model ``msg_one_line``
     - both pass
   * - A victim writeback crosses an invalidation
     - ``victim_cross`` (minimal build), ``mirror_victim_crosses_inv``
     - both pass
   * - An SF eviction hits a line with an open tracker
     - ``sf_evict_open``
     - passes
   * - All trackers are busy under a retry storm
     - ``retry_storm``, ``hot_full_load``, ``retry_evict_full``
     - all three pass
   * - Poison arrives on a line with a writeback pending
     - ``poison_wb_pending`` (minimal build), ``mirror_poison_wb_pending``
     - both pass
