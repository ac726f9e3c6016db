=========================
Top-level test plan
=========================

The top-level testbench runs two partner slices (slice 0 and slice 1, each the
other's partner) under a C++ harness built with Verilator or the team
simulator's Verilator-compatible front end. Around the slices it runs 32 caching
agents, a fabric model, one AXI4 memory per slice and an APB driver per slice. A
transaction-level reference model, written from "Scilla-HN interface", checks
every value that an agent observes and the memory images after the traffic has
drained. Everything here follows that document; where it leaves a choice open,
the harness takes the most natural reading and the choice is listed under
`Open points`_. The harness takes every port and register encoding from its own
header (``dv/top/interface_defs.h``), written from "Scilla-HN interface" and not
from the RTL's include files, so that a wrong value in those files shows at the
ports. The AXI4 response codes, which that document names without values, are
taken from the AXI4 protocol.

``make top-build`` builds the harness into ``build/top`` and ``make top-test``
runs every test of ``dv/top/tests.txt``. Each test prints exactly one line,
``TEST PASSED <name>`` or ``TEST FAILED <name>: <reason>``, and a failing test
exits non-zero. ``make coverage`` measures the RTL's line and branch coverage
with these tests (see `Coverage`_).

Harness
=======

Builds
------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Build
     - Parameters of ``sch_top``
   * - ``min64``
     - ``MIRROR_EN=0``, ``AMO_EN=0``, ``DCT_EN=0``, ``SF_SETS=64``. Every test
       except the throughput test.
   * - ``min256``
     - As ``min64`` with ``SF_SETS=256``, so that the SF (4,096 entries) is
       larger than the agents' caches together (2,048 lines) in the throughput
       test.
   * - ``def64``
     - ``MIRROR_EN=1``, ``AMO_EN=1``, ``DCT_EN=1``, ``SF_SETS=64``. The
       mirroring tests and figures, and the atomics, direct-transfer and
       random tests of the default build.
   * - ``def256``
     - As ``def64`` with ``SF_SETS=256``, for the throughput test with
       mirroring on.

A test names its build with ``+build``. The name also sets the harness's view of
the options and the SF size, and a ``def`` build turns mirroring on for both
slices after ``STATUS.INIT_DONE`` (``+mirror_on=0`` leaves it off,
``+mirror_slices`` picks the slices by bit). ``+mirror_en``, ``+amo_en`` and
``+dct_en`` set the options that the harness checks against the ``BUILD``
register. The agents copy writebacks to the mirror when a grant or snoop says
the line is mirrored, answer InvFwd and DgdFwd, and send AMO requests.

Every build compiles with ``--assert``, ``--x-assign unique`` and
``--x-initial unique``, and every run passes ``+verilator+rand+reset+2``, so
flops start from random values. The bound checkers of the units under
``dv/checkers`` are compiled in, and so is ``dv/top/sch_top_if_chk.sv``, which is
bound to ``sch_top``. An assertion failure ends the test with a failure.

Interface checker
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - Inbound credits
     - The slice never has more than 8 credits outstanding per channel, and the
       testbench sends only against a credit.
   * - Outbound credits
     - The slice sends only while its credit count is above zero.
   * - REQ credits after the walk
     - No REQ credit within ``SF_SETS`` cycles of reset release.
   * - Quiet in reset
     - While ``rst_n`` is low: no valid on SNP, RSP, DAT, AW, W or AR, no
       credit, ``rready``, ``bready`` and ``irq`` low.
   * - DAT beats
     - Beat 1 of a line follows beat 0 in the next cycle with the same header.
   * - AXI stability
     - AW, W and AR hold valid and payload until ready.
   * - AXI shape
     - ``len`` 1, ``size`` 5, INCR, line-aligned addresses, ``wlast`` on the
       second beat, strobes all, none or one aligned 8-byte word.
   * - Always ready
     - ``rready`` and ``bready`` high from 4 cycles after reset release.
   * - APB
     - ``pready`` low up to the second clock edge after reset release and
       high from then on (no other wait states).

The harness adds two checks in C++ on every outbound flit: a build without
mirroring never sends a record, and every bit outside the fields that the
message uses is zero. The memory model fails a test when the slice reads a line
while a write of it is open, or has more than 32 reads or 16 writes open.

Agents
------

Each agent has its own MESI cache (``+agent_sets``, ``+agent_ways``) and keeps
the agent rules of the interface: CleanEvict for a Shared victim, VictimWB for
E or M (header-only when clean), CompAck after every grant, snoops of one home
answered in the order received, at most 8 open requests per slice, resend after
RetryGrant with ``REQ_RESEND`` and ``REQ_RSV_TRK``, and ``RSP_VICTIM_SENT`` when
a snoop finds the line gone because its victim or CleanEvict was sent. Loads and
stores are 8-byte words. Store data has bit 7 of every byte clear and IO write
data has it set, with a per-line tag in the low bits, so that an IO write can
always be told apart from any other value of the same bytes. An agent never
stores into a line that arrived poisoned, it only drops it, but a test can make
an Exclusive copy Modified without a store, so that a poisoned line comes back
to the home with its data. An agent resends 0 to 4 cycles after its RetryGrant
arrives, or a fixed number of cycles with ``+resend_delay``. A test can let an
agent send a second RdIO of a line that already has a request open, which the
agent rules allow.

Every final answer (a grant, IoRdData, UpgradeAck, WrDone, AMO_RESP or
ERR_RESP) must find its request open at the agent, for the same line. An answer
that finds none fails the test, and when the agent has closed that transaction
id for that line before, the message names it a second answer and gives the
cycle of the first.

Each agent keeps its own map from a hashed range to the slice that is its home,
which starts as the hashed slice. An ERR_RESP ``WRONG_HOME`` to a request that
the agent did not send on purpose must come from the slice the request went to,
after that slice has handed its range over, and must name the partner. The agent
then moves the range in its map and sends the request again to the named slice,
as a new request without ``REQ_RESEND``, once it has fewer than 8 requests open
there. Later requests, writebacks and CompAcks of the range go to the new home,
and a snoop must come from the slice that the map names.

Fabric
------

The fabric keeps order per source, destination and channel only. Each message
takes the nominal latency F (``+fabric_latency``, 20 by default) plus a random
jitter (``+fabric_jitter``), and never overtakes the message ahead of it on the
same pair. A snoop is delivered to every agent of its vector. At the slice ports
the credit protocol of the interface is kept in both directions. Inbound flits
go only against credits that the slice returned. Outbound, the fabric returns 8
credits per channel after reset (from ``+credit_delay`` cycles after release)
and one for every freed buffer, some of them late (``+credit_bp``). The
credits of one outbound channel after reset (``+rsp_credits``, and likewise
``snp`` and ``dat``) and the cycles from a flit to the return of its credit
(``+rsp_credit_return``, 1 by default) can be set apart. Agents
refuse a channel in a random share of cycles (``+agent_stall``). A test can hold
the traffic of one source, destination and channel, which is how a victim is
made to cross a snoop, and can add a fixed delay to every later message of one
source, destination and channel (``Fabric::lag``). The mirroring tests use the
delay to make the record stream from a home to its partner lag, or one agent's
writeback copies to the mirror. A test can also hold back a single flit, the
first one of a source and channel that fits a rule it gives
(``Fabric::hold_one``), by a number of cycles. The flits behind it in its queue
wait too, and the fabric records when it was sent and delivered. A test can
send a flit that no agent model made (``Fabric::inject``), from a given cycle
on, so that a rogue agent breaks the agent rules while its model holds no state
for the flit. The fabric also counts, per slice port and
channel, the cycles in which a flit was ready and the slice had returned no
credit, the longest run of such cycles with the cycle it began, and the run
still going on. At a mirror's DAT input a long run means that its data pool
was full. A slice reset drops every message to or from
the slice, except FillData already sent to an agent, which answers a request
of the other slice and still arrives.

Memory and registers
--------------------

Each slice has its own image. A line never written holds a fixed function of its
address. Read latency is fixed (``+mem_latency``, 40) or has a random part, read
data of different IDs interleave, every ready has random backpressure
(``+mem_bp``), write strobes and ``wuser`` are honoured, and a test can poison
the next read of a line per beat or answer it with SLVERR or DECERR. A random
share of read beats can be poisoned (``+mem_poison``, per mille). A test can
also store poison with a line, so that every read returns it until the beat is
written again, which is how a mirror copy is poisoned in the partner's memory.
With ``+garble_poison=1`` a poisoned beat returns corrupted bytes, so a slice
that passed memory data on without its poison would be caught by the data
check. A test can also keep ``awready`` low for every mirror-region write
(``addr[52]`` set) for as long as it likes, which leaves a mirror write
accepted by the memory master but not yet issued. It can hold every AW, or
every B response, so that writes wait inside the slice or stay open at the
port, or every AR. In any test,
``+mirror_stall=N`` holds every mirror-region AR and AW for N cycles before
its ready, so that memory refuses most cycles of mirror and promoted-home
traffic.

The APB driver checks ``ID`` and ``BUILD`` after reset, sets ``PROGRESS_TIMEOUT``
and ``IRQ_ENABLE`` (and ``STARVE_BOUND`` with ``+starve_bound``), and waits for
``STATUS.INIT_DONE``. On ``irq`` it reads
``IRQ_STATUS``, pops every error log entry into the reference model and clears
the status. The driver starts an access in the first cycle after the release of
rst_n, and a test can also let it drive accesses while rst_n is low, holding
each access phase until ``PREADY``.

Mirroring
---------

To turn mirroring on, the driver writes ``NEARBY_MASK`` (``+nearby_mask``) and
``CTRL`` with ``MIRROR_ON`` and, with ``+fill_en=1``, ``FILL_EN``. It then waits
for ``STATUS.MIRROR_ACTIVE`` and reads ``CTRL`` back. Both copies of a line start
identical, because a line never written holds the same function of its address
in the home image and in the mirror region.

A monitor on the slice ports checks what mirroring adds to the messages:

* Every record leaves for the partner's node id, with ``SNP_SEQ`` counting from
  0 after each turn-on, at most 32 records unretired, and each MirrorAck
  retiring between 1 and 32 of them and never more than were sent.
* A record's ``SNP_REC_SET`` is the SF set of its line, and its line is homed
  at the sender.
* A Fill names an agent in ``NEARBY_MASK`` and is sent only with ``FILL_EN``.
* FillData goes to the node and transaction of an open Fill, in state S with
  ``DAT_MIRRORED``, and RecoveryData and FillFail go to the home for an open
  Fetch or Fill of their line. HomeData follows an open HomeWrite. The ``XID``
  of each must be the one the record carried.
* Every snoop and grant of a line carries ``SNP_MIRRORED`` or ``DAT_MIRRORED``
  exactly when mirroring of its home is on. A build without mirroring never
  sets them.
* A record leaves before the snoop or grant that it describes. An OwnAck,
  UpgradeAck or InvFwd of a mirrored line needs a Grant record naming its
  requester that no earlier grant has used, and a snoop of the agent that the
  last Grant record named, while that agent still holds the line E or M, needs
  an OwnerSnoop record naming it. A snoop to all 32 agents (a tainted set) is
  left out, because the home knows no owner there.
* Every bit outside the fields of the record or mirror message is zero.

The worked timeline, the crossing victim, the early victims and the way reuse
tests also compare the mirror copies once their traffic is quiet: every touched
line of a mirrored home that no agent holds E or M must hold the model value in
the mirror region.

An agent takes FillData only from the home's partner and only for RdShared,
installs it Shared after the data check and answers the home with CompAck
carrying the ``DAT_XID`` of the FillData.

Reference model
===============

Agents perform loads and stores on their own cached copies, at one cycle each.
The model keeps the latest value of every line, updated at every store. Because
a grant is sent only after every other copy has been invalidated, and the line
stays Busy until the CompAck, the rule "one writer or any number of readers"
holds at every cycle across the 32 caches, and the model checks it on every
state change. With that rule, a load is legal only if it returns the latest
store, and a grant is legal only if it carries the latest value.

IO operations are not performed in one agent's cache, so they get a window. An
IO write is open from its request until its WrDone leaves the slice. The home
keeps the line Busy until it answers, so the write has taken effect by then,
and the model commits it in that cycle (an AMO likewise at its AMO_RESP, whose
old value is checked there). A value that an agent receives while IO writes of
its line are still open is legal if it is the latest value with some of them
applied in some order, and the writes that it needs are committed early in that
order. IO read data is legal if it matches the value current at any point
between the request and the data. Beats that arrive poisoned are not compared.

After the traffic drains (every agent flushes its cache, the fabric and memories
are idle, ``STATUS.OPEN_TRACKERS`` reads zero, and then no AR or AW is presented
for 100 cycles, because a slice writes queued victims without a tracker and a
held AW leaves the memory looking idle), every line that was touched
must hold the model value in its home memory, except beats stored as poisoned.
No line is held at all after the drain, so when mirroring of its home is on,
every touched line must also hold the model value in its partner's mirror
region (``addr[52]`` set), except beats stored there as poisoned.

The harness sees a handover when the MirrorAck that retires the Handover record
enters the old home. From then on the home of the old range is the partner,
and the home image of those lines is the partner's mirror region. In that cycle
no agent may hold any line of the old range, and every touched line of the range
without an open IO write or AMO must hold the model value in the partner's mirror
region. The check after the drain reads the same place. The mirror copy check
applies only to a pair that is still mirroring, which after a failover is
neither slice.

Errors are checked by count. The model keeps, per slice and code, a lower and an
upper bound on the events the slice must log, and fails a test on a log entry
beyond the upper bound and on an ``ERR_COUNT`` outside the bounds at the end.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Code
     - Expected
   * - ``MEM_POISON``, ``MEM_SLVERR``, ``MEM_DECERR``
     - At least one per memory read with a poisoned or erroneous beat, at most
       one per such beat
   * - ``POISON_FORWARDED``
     - At least one per grant or IO read data that an agent received with a
       poisoned beat, at most one per poisoned memory beat
   * - ``SF_CORRECTED``, ``SF_UNCORRECTABLE``
     - One to four after an ``ECC_INJECT`` of one or two bits
   * - ``REQ_MALFORMED``, ``REQ_WRONG_SLICE``, ``REQ_TOO_MANY``
     - Exactly one per request that a test sends against that check (an AMO to
       a build without atomics counts as malformed), and one ``REQ_WRONG_SLICE``
       for every ``WRONG_HOME`` that a handed-over slice sends
   * - ``FAILOVER_REFUSED``
     - Exactly one per failover start that a test expects to be refused
   * - ``MIRROR_FILL_FAIL``
     - Exactly one at the mirror for every mirror read with a poisoned beat
       (a Fill or Fetch answered with FillFail), and at most one at the home
   * - any other
     - None

A RetryGrant that reaches an agent before the Retry it answers breaks the
agent rules, because the agent may resend only after a Retry. The agent records
it, resends once the Retry arrives, and the test fails at its end with that
reason, so that faults later in the same run are still found first.

Every request must complete within ``+request_bound`` cycles of its first send
(20,000 unless a test sets it). No fault is injected that may stall a request,
so a ``TRK_TIMEOUT`` log entry fails the test. A cycle watchdog (``+cycles``)
fails a test that hangs.

Tests
=====

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Stimulus and check
     - Cover points required
   * - ``rdshared_u``, ``_s``, ``_e``
     - RdShared to a line that is Unowned, Shared by two agents, or Modified at
       another agent. Requester ends Shared, a Modified owner ends Shared.
     - ``snoop.dgd.M`` (E case)
   * - ``rdown_u``, ``_s``, ``_e``
     - RdOwn and a store in the same three states, then a read by a third agent.
       Every other copy ends Invalid.
     - ``snoop.inv.S``, ``snoop.inv.M``
   * - ``upgrade_sole``
     - Upgrade from the only sharer. No other agent is snooped.
     - ``upgrade.ack``
   * - ``upgrade_shared``
     - Upgrade from one of four sharers. The other three end Invalid.
     - ``upgrade.ack``, ``snoop.inv.S``
   * - ``upgrade_lost``
     - Agent 0's Upgrade is held in the fabric while agent 1 upgrades the same
       line, so agent 0 is invalidated first and must get OwnAck with data.
     - ``upgrade.served_as_rdown``
   * - ``clean_evict``
     - A CleanEvict is taken, then another agent's RdOwn must not snoop the
       evicting agent.
     - ``agent.clean_evict``
   * - ``victim_clean``, ``victim_dirty``
     - VictimWB header-only from E, and with data from M, then a read by another
       agent and the final memory image.
     - ``agent.victim_clean``, ``agent.victim_dirty``
   * - ``rdio``
     - RdIO of an Unowned line and of a Modified line (owner downgraded to
       Shared).
     - ``snoop.dgd.M``
   * - ``wrio_full``, ``wrio_partial``
     - WrIO over a Modified line of another agent (owner data merged under the
       mask) and over a line that the writer itself holds.
     - none
   * - ``wrio_victim_cross``
     - A WrIO's invalidation meets the owner's VictimWB, which is held in the
       fabric. The line must end as the victim data with the WrIO bytes merged
       over it, seen by a later read and an RdIO.
     - ``snoop.victim_sent_answer``
   * - ``owner_request``
     - The owner's VictimWB is held while the same agent sends RdShared. The
       request must wait for the victim and return the agent's own data.
     - none
   * - ``victim_cross``
     - A VictimWB crosses another agent's RdOwn invalidation. The snoop is
       answered with victim-sent and the grant carries the victim data.
     - ``snoop.victim_sent_answer``
   * - ``sf_evict_open``
     - Sixteen lines fill one SF set, a tracker is kept open on one of them by
       holding its owner's answer, and a seventeenth line of the set is read.
       The open line must never be back-invalidated.
     - ``snoop.back_invalidate``
   * - ``retry_storm``
     - 256 read misses against 64 trackers with memory at 1,200 cycles, then
       stores from all 32 agents to two hot lines.
     - ``port.retry``, ``port.retry_grant``
   * - ``retry_evict_full``
     - Design review row 2. Agents 0 to 15 each read one line of nine SF sets,
       so every way of those sets holds a line, and their RSP to slice 0 is
       then held for 3,000 cycles. Agents 16 to 24 each read a new line of one
       of the sets. The first eight misses take the 8 eviction entries, whose
       InvAcks stay held, and the ninth must be answered Retry. No tracker
       frees while the answers are held, so the RetryGrant must come from a
       free unreserved tracker while the eviction buffer is still full. No
       miss may get a second Retry, and every reader holds its line Shared
       once the answers are released.
     - ``snoop.back_invalidate``, ``port.retry``, ``port.retry_grant``
   * - ``rsv_timer_grant_wait``
     - ``RSV_TIMEOUT`` is 150 and the fabric gives slice 0 one RSP credit,
       returned 100 cycles after each flit. Memory holds AR, so a line stays
       Busy behind agent 1's RdIO, and 45 RdIOs of the line from agents 2 to
       31 follow, one a cycle. 31 park and 14 are answered Retry, and the
       answers queue for the RSP credit. Every agent resends one cycle after
       its RetryGrant arrives, so every resend reaches the slice well within
       150 cycles of its RetryGrant leaving. No ``RSV_TIMEOUT`` may be logged
       or counted, and no request may be answered Retry twice.
     - ``port.retry``, ``port.retry_grant``
   * - ``rsv_timer_grant_wait_random``, ``_def`` (mirroring off)
     - Random traffic on 8 hot lines with two RSP credits returned 80 cycles
       after each flit, ``RSV_TIMEOUT`` at its reset value and every resend
       one cycle after its RetryGrant. The checks are those of
       ``rsv_timer_grant_wait``, over the whole run.
     - ``port.retry``, ``port.retry_grant``
   * - ``order_evict_dbuf_full_tight``, ``_tight_unmirrored``, ``_tight_min``
     - Agent 0 owns one line of an SF set and fifteen other lines of the set
       have two sharers each, so the owned line is the only way of the lowest
       sharer class. Agent 0 evicts it with its VictimWB held in the fabric,
       and 62 reads held by memory take 62 trackers and data buffer lines. A
       read of a seventeenth line of the set then evicts the owned line, and
       the victim is let go so that its last beat reaches slice 0 from 4
       cycles before that read to 13 cycles after it, one round per cycle.
       With seed 901, a victim 3 or more cycles ahead leaves the line
       unowned and nothing is evicted, and with one 2 cycles behind, the read
       is answered Retry and evicts nothing when it comes back. In the other
       rounds the read and the victim take the last two buffer lines, and the
       victim lands on the eviction entry before or after the entry has a
       buffer line (the ports do not show whether a round lands in the very
       cycle of the grant). Memory and the mirror copy must hold the victim's
       data, a later read must return it, the shared lines must keep both
       sharers, and after each round 64 held reads must open 64 trackers,
       which shows that no buffer line was lost.
     - ``agent.victim_dirty``, ``snoop.back_invalidate``,
       ``snoop.victim_sent_answer``
   * - ``order_evict_dbuf_full_release``, ``_release_min``
     - The same set-up with 63 held reads, so the evicting read takes the
       last buffer line and the eviction entry has to wait for one. The reads
       and the victim are then let go from 20 cycles apart with the victim
       first to 100 cycles apart with the reads first, in steps of 10. The
       checks are the same.
     - ``agent.victim_dirty``, ``snoop.back_invalidate``,
       ``snoop.victim_sent_answer``
   * - ``order_victim_<kind>``, each also ``_min`` (``_unmirrored`` for
       the AMO)
     - Agent 0 holds a line Modified. Memory stalls every AXI channel, in
       every cycle or in 90 percent of them, while 16 other agents evict dirty
       lines that take every write slot, and 0 to 3 further victims queue
       ahead. Agent 0
       then evicts the line and other agents write it: a full WrIO
       (``iowr_full``), a partial WrIO (``iowr_partial``), an AMO (``amo``),
       a RdOwn and store whose dirty data a read then takes (``rdown``), or a
       RdOwn and store followed by both WrIOs and the AMO, which take the
       owner's dirty data (``all``), or a read that is granted from the
       victim, then an Upgrade and store by the same agent, whose dirty data a
       full WrIO and a read take (``upgrade``). Sixteen rounds take eight
       timings twice. In five the requests leave 24 or 8 cycles ahead of the victim, which
       is held up to 100 cycles in two of them, so their snoops meet it. In
       three they leave 0, 8 or 16 cycles after it, and at 8 and 16 they
       reach slice 0 after the victim, so the line is idle and its victim
       waits for memory. The stall ends 30 to 380 cycles later.
       Memory and the mirror copy must end with the newest data, and three
       later reads must return it.
     - ``agent.victim_dirty``, ``snoop.victim_sent_answer``,
       ``agent.issue.wrio_full``, ``agent.issue.wrio_partial``,
       ``agent.issue.amo``
   * - ``order_issue``, ``_unmirrored``, ``_min``
     - The issue order of the memory master ("Scilla-HN interface", "Memory
       interface"), seen at the AXI ports. Agent 0 evicts a Modified line A
       while memory holds every write, either at B, so that the victim write
       is open at the port, or at AW behind a dirty victim of another line,
       so that it waits inside the slice. A read of A, a full WrIO or a
       partial WrIO of A follows, and 30 cycles later two reads of free
       lines. The writes are held 150 cycles in six rounds and 400 in six.
       While they are held, both free reads must reach AR and neither a read
       nor a second write of A may leave. Afterwards the read of A (and the
       merge read of the partial WrIO) must follow the victim's B, and the
       WrIO's write must follow it too. In every round of every test, an AW
       of a line whose earlier write has no B yet fails the test, at either
       slice and in either class. In ``order_issue`` (mirroring on) four more
       rounds hold only the partner's writes. The victim's writeback copy is
       held there, and a poisoned home read of A sends a Fetch, which the
       mirror reads at home priority. The Fetch read must wait for the
       copy's B, and a read of a free line of the partner's own range must
       reach AR while it waits. Memory and the mirror copy must end with the
       newest data and a later read must return it.
     - ``agent.victim_dirty``, ``agent.issue.wrio_full``,
       ``agent.issue.wrio_partial``, ``mirror.recovery_data`` (with
       mirroring on)
   * - ``poison_read``
     - A read with beat 1 poisoned (the DataAck must carry poison on both
       beats, because poison is kept per line), an RdIO with both beats
       poisoned, and a read answered with SLVERR.
     - ``poison.forwarded_to_agent``, ``irq.bit4``, ``errlog.entry``
   * - ``poison_wb_pending``
     - Poisoned memory reads of lines whose owner holds dirty data, once with
       the owner's victim held in the fabric. The grant must carry the owner's
       data without poison.
     - none
   * - ``wrio_full_poison``, ``_def`` (mirroring off)
     - WrIOs over a memory read that returns beat 0, beat 1 or both
       poisoned, with the IoWrData reaching the slice before the poisoned
       beat (memory at 400 cycles) or after it (IoWrData held in the fabric
       until the read is back). With every byte selected, or with the
       poisoned beat wholly selected, no poisoned byte stays in the merged
       line, so the line must be written with ``m_axi_wuser`` clear on both
       beats and a later read must get the WrIO data without
       ``DAT_POISON``. With one byte of the poisoned beat left out of the
       mask, or poison on beat 1 and only beat 0 selected, the line must be
       written poisoned and the later read poisoned. The log must hold one
       ``MEM_POISON`` per poisoned beat and ``POISON_FORWARDED`` only for a
       poisoned grant.
     - ``poison.memory_beat``, ``poison.memory_write``
   * - ``poison_forwarded_owner``, ``_def`` (mirroring off)
     - Eight agents take a line each from a poisoned memory read with RdOwn
       and make it Modified. Another agent then reads each line with
       RdShared, RdOwn or RdIO, so the home snoops the owner, gets its
       poisoned DgdWB or InvWB and sends DataAck, OwnAck or IoRdData with
       ``DAT_POISON``. Every such message that leaves the home must have one
       ``POISON_FORWARDED`` entry naming the requester, the tracker
       (``DAT_XID``) and the line, and ``ERR_COUNT`` of the code must equal
       their number. A line whose poisoned read is replaced by its owner's
       dirty data is granted clean and must not be counted. In the default
       build RdShared and RdOwn are forwarded by the owner and do not reach
       the count.
     - none
   * - ``ecc_double_excl``
     - ``ECC_INJECT`` flips two bits of the entry written by an RdOwn. The next
       RdOwn of the line must snoop all 32 agents and get the first owner's
       data.
     - ``irq.bit2``, ``errlog.entry``
   * - ``ecc_single``
     - One bit flipped, corrected, and the owner still downgraded by a read.
     - ``errlog.entry``
   * - ``amo_disabled``
     - An AMO to a build without atomics is answered ERR_RESP ``DISABLED`` and
       logged as ``REQ_MALFORMED``.
     - ``port.err_resp_expected``
   * - ``bad_requests``
     - A request sent to the wrong slice (ERR_RESP ``WRONG_HOME`` naming the
       real home), one with a reserved bit set (``MALFORMED``), and a ninth
       request while eight are held open by slow memory (``TOO_MANY``).
     - ``port.err_resp_expected``, ``errlog.code2``
   * - ``answer_wrong_snoop_src``, ``_def``
     - Agent 1 holds a line Shared and agent 2 sends RdOwn. The Inv to agent 1
       is held 300 cycles, and agent 9, never snooped, answers it with InvAck.
       That InvAck must be logged as ``RSP_UNEXPECTED`` (node 9) and dropped,
       and the OwnAck must leave only after agent 1's InvAck has come in.
     - none
   * - ``answer_evict_wrong_src``, ``_def``
     - Agents 0 to 15 share one line each of an SF set and agent 20 reads a
       seventeenth. The eviction's Inv to the victim's holder is held 300
       cycles while agent 25 answers it. The InvAck must be logged and
       dropped, and a RdOwn of the victim line by agent 21 must park until the
       holder's InvAck has ended the eviction.
     - ``snoop.back_invalidate``
   * - ``answer_comp_ack_wrong_src``, ``_def``
     - Agent 1's OwnAck is held 300 cycles and agent 7 sends CompAck with its
       ``RSP_XID``. The CompAck must be logged and dropped, and the line must
       stay Busy, so that agent 2's RdOwn snoops agent 1 only after agent 1's
       own CompAck.
     - none
   * - ``answer_owner_wb_wrong_src``, ``_def``
     - Agent 3 holds a line Modified and agent 4 reads it. The Dgd (DgdFwd in
       ``def64``) is held 300 cycles while agent 11 sends a dirty DgdWB of
       0xEE. Both beats must be logged as ``DAT_UNEXPECTED`` (node 11, ID the
       opcode), memory must never be written with 0xEE, and agent 4 and
       memory must get agent 3's data.
     - none
   * - ``answer_io_data_wrong_src``, ``_def``
     - Agent 5 sends WrIO with ``REQ_MASK`` 0xFFFF and its IoWrData is held
       200 cycles, while agent 12 sends IoWrData for the WrPull. Both beats
       must be logged as ``DAT_UNEXPECTED`` (node 12, ID the opcode), WrDone
       must follow agent 5's data, and memory must hold agent 5's bytes.
     - none
   * - ``answer_second_ack``, ``_def``
     - Agents 6 and 7 share a line and agent 8 sends RdOwn. The Inv to agent 6
       is held 400 cycles and agent 7 sends its InvAck twice. The second must
       be logged and dropped, and the OwnAck must wait for agent 6's InvAck.
     - none
   * - ``ack_idle_evict``, ``_def``
     - An idle slice gets InvAck and DgdAck with each ``RSP_XID`` 64 to 71,
       and two with a tracker's id, 150 cycles apart. Each must be logged as
       ``RSP_UNEXPECTED`` with its sender as node and its XID as ID. An SF
       eviction afterwards must still hold its line Busy until the holder has
       answered.
     - none
   * - ``second_answer_dgd``, ``second_answer_dgd_fwd_def`` (mirroring off)
     - Agent 5 holds a line Modified in both beats and agent 14 reads it. Agent
       5 answers the Dgd (DgdFwd in ``def64``) with its dirty DgdWB and also
       sends DgdAck, which the fabric delivers one cycle after beat 0, while
       beat 1 comes 40 cycles (28 in ``def64``) after beat 0. The DgdAck must be
       logged once as ``RSP_UNEXPECTED`` (node 5, ID the snoop's XID) and
       nothing else logged. Agent 14 must get exactly one answer with agent 5's
       data, the home's DataAck or the FwdData, and every memory write of the
       line must hold agent 5's data. Agent 5's next writeback of another line
       must then be taken whole, and the line must serve a store and a read.
     - none
   * - ``second_answer_inv``, ``_def``
     - As ``second_answer_dgd`` with an RdOwn from agent 14, so that agent 5
       answers Inv (InvFwd of a mirrored line in ``def64``) with its dirty
       InvWB and InvAck one cycle after beat 0, beat 1 at 40 cycles (30 in
       ``def64``). No OwnAck may leave after the InvFwd.
     - none
   * - ``second_answer_sweep``, ``_def`` (mirroring off), ``_gap40``
     - Agent 6 answers the Dgd of agent 15's RdIO with its dirty DgdWB and a
       DgdAck, one line for each offset of the DgdAck from 6 cycles before
       beat 0 to 4 cycles after beat 1, with beat 1 12, 20 or 40 cycles after
       beat 0 (``+gap``). ``+first`` and ``+last`` run part of the sweep. Each offset must
       end in one of the two outcomes that "Scilla-HN architecture" ("Answer
       matching") allows, the DgdAck logged and the writeback taken, or both
       beats logged as ``DAT_UNEXPECTED`` and the DgdAck taken. From one cycle
       after beat 0 on, and at every offset after one that gave the
       writeback, only the writeback may be taken. The IoRdData must be the
       home's only answer, it and memory must hold agent 6's data or memory's
       old data to match, and agent 6's next writeback of another line must
       be taken whole. The outcome of each offset is printed.
     - none
   * - ``second_answer_sweep_clean``, ``_def`` (mirroring off)
     - As ``second_answer_sweep``, but agent 6 holds the line clean (E) and
       answers with a header-only DgdWB, and the DgdAck is placed from 6
       cycles before the header to 6 cycles after it. Each offset must end
       with the header taken and the DgdAck logged as ``RSP_UNEXPECTED``
       (node 6, ID the XID), or the DgdAck taken and the header logged as
       ``DAT_UNEXPECTED`` (node 6, ID the DgdWB opcode), and nothing else
       logged. From one cycle after the header on, and at every offset after
       one that gave the header, only the header may be taken. Agent 15 must
       get exactly one IoRdData with memory's data, memory must not change,
       and a read of the line, agent 6's next header-only DgdWB and its next
       dirty DgdWB must follow with nothing logged. The outcome of each offset
       is printed.
     - none
   * - ``second_answer_evict``, ``_def`` (mirroring off), ``_mirror``
     - Agent 3 holds the first of 16 lines of one SF set Modified, and the
       other 15 are Shared by two agents each. Agent 25 reads a seventeenth
       line of the set, and the eviction sends Inv to agent 3, which answers
       with its dirty InvWB and also sends InvAck with the eviction entry's
       XID one cycle after beat 0, beat 1 30 cycles after beat 0. The InvAck
       must be logged once as ``RSP_UNEXPECTED`` (node 3, ID the entry's XID)
       and nothing else logged. Every memory write of the victim line must
       hold agent 3's data, agent 25 must get exactly one grant, a later read
       of the victim line must return agent 3's data, and agent 3's next
       writeback of another line must be taken whole. ``_mirror`` also
       compares the mirror region with home memory.
     - none
   * - ``second_answer_evict_sweep``, ``_def`` (mirroring off)
     - The eviction of ``second_answer_evict`` once for each offset of the
       InvAck from 6 cycles before beat 0 to 34 cycles after it. Each offset
       must end in one of the two outcomes that "Scilla-HN architecture"
       ("Answer matching") allows, with memory holding agent 3's data or the
       older data to match. From one cycle after beat 0 on, and at every
       offset after one that gave the InvWB, only the InvWB taken whole and
       the InvAck logged is accepted. After each offset a read of the victim
       line and agent 3's next DgdWB must be served with nothing logged. The
       outcome of each offset is printed.
     - none
   * - ``beat_state_after_drop``, ``_def``
     - Agent 6 holds line X Modified and answers the Dgd (DgdFwd in
       ``def64``) of agent 14's RdShared with its DgdWB, beat 0 in cycle n,
       DgdAck in n+2 and beat 1 in n+5. The DgdAck must be logged once as
       ``RSP_UNEXPECTED`` (node 6, ID the XID) and the DgdWB taken whole.
       2,000 cycles later agent 6 holds line Y Modified and answers agent 15's
       RdShared with a correct DgdWB, whose every byte must reach agent 15 and
       memory. Agent 6's VictimWB and IoWrData follow and must be taken whole,
       and later requests of both lines must be served with nothing logged.
     - none
   * - ``beat_state_dropped_beats``, ``_def``
     - Nine cases, one agent each, of beats that are dropped: a whole
       writeback to an idle tracker, an InvWB to a tracker that did not snoop
       the sender, IoWrData for another agent's WrIO, a staged VictimWB beat 0
       followed by a beat 1 naming an idle tracker, an IoWrData beat 0 taken
       into the sender's own WrIO line followed by a beat 1 naming an idle
       tracker, and a lone IoWrData beat 1, which is out of order. In the
       other three a beat 1 passes its own lookup but has no taken beat 0 of
       its message ahead of it: a DgdWB beat 0 naming an idle tracker followed
       by a beat 1 naming the tracker that waits for the sender's DgdWB, an
       IoWrData beat 0 taken into the sender's WrIO line followed by a DgdWB
       whose beat 0 is out of order and whose beat 1 names the waiting
       tracker, and, for a WrIO of a line the sender holds Modified, an
       IoWrData beat 0 followed by an InvWB beat 1 with the same XID. In
       these the snoop and the WrPull are held, so the sender's own DgdWB,
       InvWB and IoWrData come afterwards and must be taken whole, with the
       grant and memory holding the sender's bytes (merged under the mask for
       the WrIO). Each dropped beat must be logged once as
       ``DAT_UNEXPECTED``, except the staged VictimWB beat 0, which is
       abandoned with no entry. Nothing else may be logged, and the agent's
       next writeback, VictimWB and IoWrData must each be taken whole, checked
       byte by byte through memory and through the grant where there is one.
       ``+case`` runs one case.
     - none
   * - ``beat_state_other_xid``, ``_def``
     - Agent 5 holds two lines Modified and agents 30 and 31 send RdShared,
       so that it owes trackers 0 and 1 a DgdWB, and both snoops are held. A
       DgdWB beat 0 to tracker 0 is taken, and a DgdWB beat 1 to tracker 1
       follows and must be logged once as ``DAT_UNEXPECTED``. It ends the
       first message, which stays tracker 0's answer, so agent 5's own DgdWB
       to tracker 0 must be logged as ``DAT_UNEXPECTED`` for each beat. Until
       tracker 0 logs ``TRK_TIMEOUT`` (node 30, ID its XID), which must come no
       sooner than ``PROGRESS_TIMEOUT`` after agent 30's request and no later
       than 1,000 cycles past it counted from agent 5's last beat, the home
       must send agent 30 no grant of the line and write no memory, and
       ``STATUS.OPEN_TRACKERS`` must read 1. Tracker 1 must take agent 5's own
       DgdWB whole, with the grant (none after a DgdFwd) and memory holding
       agent 5's bytes. Nothing else may be logged. The test sets
       ``PROGRESS_TIMEOUT`` to 4,000 and resets the home at the end, because
       tracker 0 never closes, so ``_def`` runs with mirroring off.
     - none
   * - ``beat_state_ended_hdr``, ``_def``
     - As ``beat_state_other_xid``, but agent 5 holds the first line
       Exclusive, so its own answer to tracker 0 is a header-only DgdWB, which
       must be logged once as ``DAT_UNEXPECTED``.
     - none
   * - ``beat_state_ended_inv``, ``_def``
     - As ``beat_state_other_xid`` with RdOwn, Inv (InvFwd in ``def64``) and
       InvWB. The home must grant agent 30 nothing. In ``def64`` agent 5's own
       InvWBs are header-only, so one entry is logged for tracker 0 and agent
       31 gets its line from agent 5's FwdData.
     - none
   * - ``beat_state_ended_twice``, ``_def``
     - As ``beat_state_other_xid``, with a DgdAck of agent 5 for tracker 0
       between the ending beat 1 and its own DgdWB. The DgdAck must be logged
       as ``RSP_UNEXPECTED`` (node 5, ID its XID) and both beats of the DgdWB as
       ``DAT_UNEXPECTED``.
     - none
   * - ``ended_wb_dgd``, ``_def`` (mirroring off)
     - Agent 5 holds line X Modified and agent 14 reads it, so agent 5 owes
       tracker 0 a DgdWB (Dgd, or DgdFwd in ``def64``). Beat 0 with XID 0 is
       taken in cycle n, a DgdWB beat 1 with XID 1 follows in n+1, a DgdAck
       with XID 0 in n+4 and agent 5's own beat 1 in n+41. The XID 1 beat and
       the late beat 1 must be logged as ``DAT_UNEXPECTED`` and the DgdAck as
       ``RSP_UNEXPECTED`` (node 5, ID 0, X), and nothing else until tracker 0
       logs ``TRK_TIMEOUT``, no sooner than ``PROGRESS_TIMEOUT`` (set to
       1,000). Until then agent 14 must get no DataAck or OwnAck, X must not be
       written to memory, and ``STATUS.OPEN_TRACKERS`` must read 1. The test
       resets the home at the end. Every flit must reach the home in its
       planned cycle, or the test fails.
     - none
   * - ``ended_wb_dgdfwd``, ``_mirror``
     - As ``ended_wb_dgd`` in ``def64`` with DgdFwd, agent 5's FwdData to
       agent 14 and agent 14's CompAck in n+12. Agent 14 must get no second
       grant. ``_mirror`` runs with mirroring on and aborts the home's
       mirroring before the reset, because a drain waits for the tracker
       that never closes.
     - none
   * - ``ended_wb_inv``, ``_def``
     - As ``ended_wb_dgd`` with RdOwn, Inv (InvFwd in ``def64``) and InvWB.
       ``_def`` keeps mirroring on, because the InvWB that answers an InvFwd
       of a line that is not mirrored is header-only.
     - none
   * - ``ended_wb_legit_between``, ``_def`` (mirroring off)
     - Agent 5 owes tracker A a writeback of X and tracker B one of Y. After
       beat 0 to A, a beat 1 with B's XID ends A's message, agent 5 then
       sends its whole writeback to B, and then an ack to A. B's writeback
       must be taken whole, B's requester served with agent 5's data and Y
       written once. The ack to A must be logged as ``RSP_UNEXPECTED`` and A
       must make no grant until its ``TRK_TIMEOUT``.
     - none
   * - ``ended_evict``, ``_def`` (mirroring off), ``_mirror``
     - The eviction of ``second_answer_evict``, with agent 3 sending InvWB
       beat 0 (XID 64) in cycle n, an InvWB beat 1 with XID 65 in n+1, the
       InvAck (XID 64) in n+4 and its own beat 1 in n+41. The InvAck must be
       logged as ``RSP_UNEXPECTED`` (node 3, ID 64, the victim line) and both
       beat 1 flits as ``DAT_UNEXPECTED``, with ``ERR_COUNT`` to match. Agent
       25 must get exactly one DataAck, the victim line must never be written
       to memory, and a later RdShared of it from agent 21 must get nothing
       (no grant, no Retry, no snoop) for 1,500 cycles, because the eviction
       keeps it Busy. ``_mirror`` mirrors slice 0's range only, checks the
       Inv's mirrored mark, the OwnerSnoop record and that every mirror write
       of the line is one whole line. The test resets the home at the end.
     - none
   * - ``ended_evict_legit_between``, ``_def`` (mirroring off)
     - As ``ended_evict``, with a whole, owed DgdWB of another line from agent
       3 between the XID 65 beat and the InvAck. It must be taken, its read
       completed and memory must hold agent 3's data for that line.
     - none
   * - ``ended_evict_second_wb``, ``ended_evict_second_hdr``, ``_def`` (mirroring off)
     - As ``ended_evict``, with a whole second InvWB (XID 64), or a header-only
       one, in place of the InvAck. It must be logged as ``DAT_UNEXPECTED``,
       each beat or its header, and the eviction keeps waiting.
     - none
   * - ``evict_pair_trk``, ``_def`` (mirroring off)
     - Two entries open at once, on legal traffic (``+agent_ways=20``, so
       that agent 3 can hold all sixteen lines of a set). Agent 3 holds X
       Modified and shares the lines of a full set with agent 4. Agent 14
       reads X (Dgd, or DgdFwd in ``def64``) and agent 25 reads a seventeenth
       line of the set (Inv, XID 64). Agent 3 sends a whole DgdWB to the
       tracker and then an InvAck to XID 64. Both must be taken, nothing
       logged, agent 14 served with agent 3's data and the eviction completed.
     - none
   * - ``evict_pair_ended``, ``_def`` (mirroring off)
     - Eviction entry 0 is held open by sharers that hold their InvAcks, and
       ``ended_evict`` is built in entry 1 (XID 65, the stray beat 1 under
       XID 66). Exactly two ``DAT_UNEXPECTED`` and one ``RSP_UNEXPECTED``
       (node 3, ID 65, the line) must be logged, and entry 1 keeps waiting.
     - none
   * - ``evict_pair_owner_sharer``, ``_def`` (mirroring off)
     - Agent 3 owns the victim of eviction entry 0 and shares that of entry 1,
       in two full sets. It sends a whole InvWB to XID 64 and then an InvAck to
       XID 65. Both must be taken with nothing logged, memory must hold agent
       3's data for the first victim, and both evictions must complete.
     - none
   * - ``ended_wb_random_s1`` to ``_s3``, ``ended_wb_random_def_s1`` to
       ``_s3`` (mirroring off)
     - 48 rounds from the seed (``+rounds``), each from a reset home. An
       owner holds a line Modified (or Exclusive, so that its answer is
       header-only), and another agent's RdShared, RdOwn or RdIO, or an SF
       eviction of a full set, snoops it. The snoop is held and the test
       sends the owner's answer: its writeback, then a beat 1 of another XID,
       a header-only or whole writeback to a second tracker it owes, or
       nothing, then an ack 0 to 12 cycles after beat 0, a whole or
       header-only second writeback, or nothing, with its own beat 1 in
       order, after the break or 41 cycles after beat 0. Some rounds keep the
       rules (the writeback alone, or a VictimWB with a victim-sent ack), and
       a third of them have jitter on DAT and RSP. A model of "Request
       checks" gives the log entries (code, node, ID, address) and which
       entries end with the writeback and which wait. A completed entry must
       grant the owner's data (none after a forward) and write it to memory
       when dirty. A waiting tracker must log ``TRK_TIMEOUT`` (the test sets
       ``PROGRESS_TIMEOUT`` to 1,500) and send nothing, a waiting eviction
       must leave a later RdShared of its line unanswered, and neither may
       write the line. ``STATUS.OPEN_TRACKERS`` and ``ERR_COUNT`` must agree.
       The counts of each kind of round are printed, and a kind that never
       ran fails the test. ``+keep_going`` runs every round and counts the
       failed ones.
     - none
   * - ``random_*``
     - Random loads, stores, evictions, RdIO and WrIO from 32 agents on fixed
       seeds: a 64-line pool, a hot 8-line pool (twice, once without IO),
       heavy backpressure on every port and memory channel, a high IO share,
       random poison, a 4,096-line pool that forces SF evictions, and a slow
       fabric.
     - none (summary printed)
   * - ``reset_traffic``, ``reset_traffic_s401``
     - Slice 0 is reset in mid-traffic (two seeds) while slice 1 keeps running. The agents
       drop every copy of slice 0's lines, the fabric links and memory port of
       slice 0 are reset with it, the model restarts those lines from memory,
       and the first APB access comes in the first cycle after release.
     - ``reset.apb_first_cycle``, ``reset.mid_traffic``
   * - ``first_cycle``
     - The fabric returns its outbound credits in the cycle after the slice's
       first credit pulse, the earliest that "Scilla-HN interface" ("Reset")
       allows, at start and after a reset of slice 1 in mid-traffic, with an
       APB access in the first cycle after reset release.
     - ``reset.apb_first_cycle``
   * - ``apb_reset_release``, ``_def`` (mirroring off)
     - Each slice is reset, and rst_n rises between two clock edges. A write
       of 0x100 to ``NEARBY_MASK`` has its setup cycle end at the first rising
       edge after that and its access cycle in the next one, and must take
       effect (or be held with ``PREADY`` low and take effect when it
       completes) without ``PSLVERR``. A write whose setup and access cycles
       both lie while rst_n is low must not see ``PREADY`` until rst_n has
       risen, and must take effect when it completes. A ``STATUS`` read at the
       release, and one issued while rst_n is low, must return the slice and
       partner ids with every other field zero (``INIT_DONE`` is left out when
       the read ends more than 8 cycles after the release).
     - none
   * - ``latency``
     - Eight unloaded read misses. Request on ``req_in_valid`` to
       ``m_axi_arvalid`` at most 6 cycles, last R beat to the first DAT beat at
       most 3 cycles.
     - none
   * - ``throughput``
     - 32 agents issue random-address reads to slice 0 that all miss the SF,
       memory at 40 cycles, F = 20. DataAck and OwnAck lines on slice 0's data
       port per cycle over a 10,000-cycle window after 2,000 cycles of
       warm-up must be at least 0.45. This runs with mirroring off in
       ``min256``. ``throughput_mirror`` runs the same test in ``def256`` with
       mirroring on, which is the target as specified.
     - none
   * - ``throughput_two_open``
     - As ``throughput`` with at most two reads open per agent, so that 64
       reads are open at most and few wait in the retry list. A second
       measurement of the same target.
     - none
   * - ``throughput_store_mirror``, ``throughput_store``
     - 32 agents issue stores to random lines of slice 0 that all miss
       (RdOwn), with 15 % loads so that full agent sets drop Shared lines by
       CleanEvict as well as dirty lines by VictimWB. Memory at 40 cycles,
       F = 20, ``def256``, mirroring on at both slices or off. The test prints
       OwnAck lines per cycle on slice 0's data port over a 10,000-cycle
       window after 3,000 cycles of warm-up, and the loads' DataAcks besides.
       ``+warmup`` and ``+window`` set both on the command line.
       The requirements give no store-miss figure, so the test asserts no
       rate. It requires at least one OwnAck, VictimWB and CleanEvict in the
       window and records from slice 0 exactly when mirroring is on, and the
       model checks every value and both images after the drain.
     - none

Throughput warm-up
------------------

A throughput window must open only once the agents' caches are full. Until
then a miss displaces nothing, so slice 0 sees fewer victims and CleanEvicts
than grants and the figure reads high. The 32 caches hold 2,048 lines
together. Reads fill them in about 4,000 cycles. Store misses fill them in
over 10,000 cycles, and the victims they displace then queue in the fabric in
front of DAT in. A settled figure therefore needs a warm-up of 20,000 cycles
for the read tests, and of 30,000 cycles with a 40,000-cycle window for the
store tests. We take a window as settled when the victims and CleanEvicts
that reach slice 0 in it come close to its grants.

The test list keeps the short warm-up (2,000 cycles for reads, 3,000 with a
10,000-cycle window for stores), because with the long one these ``def256``
tests ran past the simulator's 300 s of wall clock when ``make test`` runs
them beside the rest of the suite on 8 cores. The settled figures below were
measured by running each test alone with ``+warmup`` and ``+window`` added on
the command line, and the README gives both.

The store-miss figure over a 10,000-cycle window for each warm-up, on the RTL
of commit 647de6c with the seeds of the test list:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Warm-up (cycles)
     - ``throughput_store`` (mirroring off)
     - ``throughput_store_mirror`` (mirroring on)
   * - 3,000
     - 0.217 (1,724 victims and CleanEvicts for 2,562 grants)
     - 0.204 (1,322 for 2,393)
   * - 10,000
     - 0.168 (1,963 for 1,967)
     - 0.205 (1,891 for 2,418)
   * - 20,000
     - 0.167 (1,988 for 1,980)
     - 0.169 (2,088 for 1,985)
   * - 30,000
     - 0.168 (1,967 for 1,969)
     - 0.203 (1,902 for 2,389)

With mirroring off the victims match the grants from 10,000 cycles on, and
with mirroring on only after about 25,000 cycles. Even then one 10,000-cycle
window is not enough, because the victim queue fills and drains over tens of
thousands of cycles. A copy of the test that printed its counts every 2,500
cycles up to cycle 100,000 (same seeds, kept outside the repository) showed
later 10,000-cycle windows reading from 0.150 to 0.192 with mirroring off and
from 0.160 to 0.203 with it on. The 40,000-cycle window after 30,000 cycles
gives 0.168 with mirroring off and 0.179 with it on, on the same RTL.

On commit 84baee3, with the data buffer's AR hold, the tests gave 0.235
(mirroring off) and 0.204 (on) after 3,000 cycles and 0.165 and 0.177 over the
40,000-cycle window. The same copy of the test showed 10,000-cycle windows from
0.150 to 0.190 with mirroring off after 10,000 cycles and from 0.158 to 0.192
with it on after 25,000.

On both commits the read tests gave 0.495 (``throughput``) and 0.497
(``throughput_mirror``) after 2,000 cycles of warm-up and 0.489 and 0.487
after 20,000.

Write order on one line
-----------------------

The ``order_`` tests were also run against one deliberate test bug, applied to
a copy of the RTL outside the repository. It is not part of the design.

.. list-table:: Deliberate test bugs
   :header-rows: 1
   :widths: 36 64

   * - Bug
     - Result
   * - An eviction entry whose owner's victim lands before the entry has
       its data buffer line keeps its line request, and the line granted
       later replaces the victim's.
     - ``order_evict_dbuf_full_tight``, ``_tight_unmirrored`` and
       ``_tight_min`` fail on the memory image, which holds stale data. Run
       one timing at a time in ``def64`` with seed 901, the bug shows
       whenever the victim's last beat reaches slice 0 from 2 cycles before
       the evicting read to 3 cycles after it, except at 2 cycles after,
       where nothing is evicted. ``order_evict_dbuf_full_release`` passes
       with it.

The ``order_victim_`` tests pass whether or not a tracker's memory write is
also held while a victim write of its line is queued. In every round whose
trace was read (full WrIO, AMO and ``all``, mirrored and not), the later home
write came after a read of the line that had waited for the victim, or after
the transaction that took the victim had completed. Trackers therefore hold
only their reads behind the queue.

Mirroring tests
---------------

These run in ``def64`` with mirroring on for both slices. Slice 0 is the home of
every line the tests use and slice 1 its mirror. The last column names the row
of "Design review" that the test covers.

.. list-table::
   :header-rows: 1
   :widths: 24 60 16

   * - Test
     - Stimulus and check
     - Review row
   * - ``mirror_worked_timeline``
     - Three agents take turns writing and reading one line (store, store,
       load, store, load, then a nearby fill, a load and a store) while the
       record stream lags by 300 cycles and two owners' copies lag by 150 and
       400. Each of the three owners' writebacks passes through its own source
       queue at the mirror, and at least two of them must arrive ahead of
       their OwnerSnoop (the third is made to arrive after it). The fill in
       the middle must carry the last store.
     - 5
   * - ``mirror_victim_crosses_inv``
     - The owner's VictimWB to the home is held while another agent's RdOwn
       snoops it, and the record stream lags. The mirror must write the victim
       copy on arrival, retire the late OwnerSnoop without a writeback, and the
       RdOwn must complete from the victim once it is released.
     - 4
   * - ``mirror_victim_held_in_fabric``
     - The owner's victim copy to the mirror is held after the home took the
       victim. A nearby reader's Fill, and then a poisoned home read's Fetch,
       of the line must wait for that copy and return the owner's data. Then
       fifteen Shared lines and the victim's line fill one SF set, and while
       the victim copy is held a new line takes the way it freed. Its Inv
       record may not retire before the victim, and a later fill of the
       victim's line must carry the owner's data.
     - 3
   * - ``mirror_early_victims``, ``mirror_early_victims_s802``
     - Two seeds. A snoop of one owner is held while that agent takes and
       evicts 20 more lines, so early grants overtake the snoop and their
       victim copies reach the mirror ahead of its InvWB. At least 15 must (the window of 32
       records holds the OwnerSnoop and Grant of the snooped line and two
       records for each of 15 lines). With the window full, a RdOwn and a
       RdShared of lines owned by other agents may not snoop those owners,
       because their OwnerSnoop records can not leave. Everything completes
       when the snoop is released.
     - 5, 6
   * - ``mirror_poison_wb_pending``
     - Poisoned home reads of mirrored lines with the owner's data pending: a
       dirty owner, a victim held on its way to the home and the mirror, and a
       victim copy held on its way to the mirror only. No grant carries poison.
     - none
   * - ``mirror_poison_rdshared``, ``mirror_poison_rdown_recovery``
     - RdShared of a Shared line and RdOwn of an Unowned line whose home read
       is poisoned on beat 0, beat 1 or both. The requester gets the last
       stored data without poison, a Fetch record is sent, the home copy is
       rewritten with good data, and for RdOwn the Grant record follows the
       Fetch and precedes the OwnAck.
     - 18
   * - ``mirror_poison_both``
     - A poisoned home read behind an RdIO is repaired by Fetch. With the
       mirror copy poisoned as well, the Fetch gets FillFail and the home's
       second read decides: a good second read is granted clean, and a line
       poisoned in both memories is granted with poison and logged as
       ``POISON_FORWARDED``.
     - none
   * - ``dct_fallback_poison``
     - With direct transfer, agent 1 holds a mirrored line clean and its
       VictimWB is held in the fabric while agent 0's RdOwn sends the InvFwd.
       Agent 1 answers victim-sent, the home reads memory and the read is
       poisoned. The OwnAck carries ``DAT_POISON``, no Fetch record is sent,
       and ``POISON_FORWARDED`` is logged.
     - none
   * - ``mirror_tainted_owner``
     - A double-bit error loses the SF entry of a mirrored line that agent 0
       holds Modified. Agent 1's RdOwn misses in the tainted set, invalidates
       every agent and gets agent 0's data. The RdOwn must complete, the
       stream keep moving and the mirror copy end current.
     - 9, 19
   * - ``mirror_tainted_rdshared``
     - The same lost entry, but agent 1 reads the line with RdShared, which
       snoops every agent and takes agent 0's InvWB. Then 32 stores to lines
       of other sets send at least 48 records, the mirror copy of the line
       must be current, and a nearby RdShared (a Fill record), a RdOwn and a
       RdShared of the line must complete. The mirror copy then equals the
       home copy, and the mirror logs no ``DAT_UNEXPECTED``.
     - 9, 19
   * - ``mirror_io_owned``
     - RdIO and WrIO of lines that another agent owns, served at once and
       from the park list behind the owner's own RdOwn while the record stream
       lags, so HomeData reaches the mirror ahead of its HomeWrite. Each snoop
       of the owner follows an OwnerSnoop record, each WrIO sends HomeWrite
       and HomeData, a nearby fill after the write carries it, and the mirror
       copies end current.
     - none
   * - ``mirror_fill``
     - A nearby RdShared of a Shared line is served by FillData and the home
       reads no memory. A reader outside ``NEARBY_MASK``, a nearby miss and a
       nearby read with ``FILL_EN`` clear are served from home memory with no
       Fill record. Eight more fills of one agent and then eight open misses
       from it must not trip ``TOO_MANY``, because a Fill record closes the
       request at the home.
     - 14
   * - ``mirror_fill_fail``
     - The mirror copy is poisoned in the partner's memory. A nearby fill gets
       FillFail, the home reads its memory and grants good data, and the next
       owner's writeback rewrites the mirror copy without poison.
     - none
   * - ``mirror_evict_owned_way_reuse``
     - Sixteen agents own the sixteen lines of one SF set, and four more lines
       of the set are taken with ownership while the stream and some owners'
       copies lag. Replaying the records of the set, no Inv or Grant of a line
       may take a way before the OwnerSnoop of the owned line it evicts.
     - 17
   * - ``mirror_poison_victim_pool``
     - Agent 3 stores into a line and evicts it while the mirror's memory
       holds every mirror-region write at AW, so the victim's mirror write is
       accepted by the memory master but not issued. A poisoned home read of
       the line then sends a Fetch. In the first round the victim copy is
       held in the fabric until the Fetch has reached the mirror, so the Fetch
       must take it. In the second it arrives first and is written on
       arrival. With the writes held for 400 cycles no mirror read of the line
       may issue and the read may not be granted. Once they are released, the
       mirror read of the line must follow the B of the victim's write, the
       requester gets the victim's data without poison and the home copy is
       rewritten with it.
     - closure review, poisoned read behind a pool victim
   * - ``dbuf_poison_recovery_burst``
     - 64 reads of mirrored lines at once, every home read poisoned, while 16
       agents send 32 dirty victims. All 64 are granted without poison and
       all 64 home copies are rewritten.
     - 20
   * - ``mirror_first_cycle``
     - The fabric returns outbound credits in the cycle after the slice's
       first credit pulse and the first APB access comes in the first cycle
       after release. Random traffic with mirroring on
       and fills for half of the agents, then mirroring is turned off, slice 1
       is reset (again with credits and APB in the first cycle), mirroring is
       turned on again and the traffic runs once more.
     - none
   * - ``mirror_latency``
     - Eight unloaded read misses from nearby agents with fills on. Request to
       AR at most 6 cycles, last R beat to the first DAT beat at most 3, and
       no Fill record.
     - 14, 15
   * - ``mirror_upgrade_delta``
     - Mirroring on at slice 0 only. Eight sole-sharer upgrades at each slice,
       from ``req_in_valid`` to the UpgradeAck on ``rsp_out_valid``. The worst
       case with mirroring on may be at most 2 cycles longer than with it off.
     - none
   * - ``mirror_poison_time``
     - Eight poisoned reads of mirrored lines (RdShared and RdOwn, each beat
       pattern) at the nominal latencies. From the R handshake of the first
       poisoned beat to ``dat_out_valid`` with beat 1 of the correct grant at
       most 150 cycles, and the home copy rewritten.
     - 18
   * - ``throughput_mirror``
     - ``throughput`` in ``def256`` with mirroring on. Target 0.45 lines per
       cycle.
     - 11

Mirroring mode changes and errors
---------------------------------

These tests run in the default build with mirroring on at both slices. A watch
on the ports of both slices counts the records each home sends and the credits
of the MirrorAcks it receives. It restarts a timer at every MirrorAck and at
every record that finds the window empty, and it notes when the APB driver
reads each interrupt cause. ``IRQ.MIRROR_TIMEOUT`` must be read between
``MIRROR_TIMEOUT`` - 8 and ``MIRROR_TIMEOUT`` + 600 cycles after that restart.
The low slack covers the cycles between the port and the home's counter, and
the high slack the interrupt service, which may be busy popping the log. The
interrupt fails any test in which no partner was stalled.

When a home turns mirroring off, its mirror copies stop following the home.
From that moment the test leaves out of the mirror check every line of that
home that is held E or M, every line that is later written, granted E or M or
given an IO write or AMO, and every line whose writeback copy reaches the mirror
after Stop (or after the record stream was held). Every other mirror copy of the
home must still hold the model value once the traffic has drained. The harness
then copies each home image into its partner's mirror region, as software must
before turning mirroring on, turns mirroring on again at both slices and runs
more traffic, so the final check covers every touched line again and the new
stream must start at ``SNP_SEQ`` 0.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Stimulus and check
     - Cover points required
   * - ``mirror_off_mid_traffic``
     - Design review row 8. Slice 0 clears ``CTRL.MIRROR_ON`` while random
       traffic runs on both ranges. ``STATUS.MIRROR_DRAINING`` is set at once,
       exactly one Stop leaves, no record follows it, ``IRQ.MIRROR_OFF_DONE``
       is raised and both status bits are clear afterwards, and no grant or
       snoop carries a mirrored bit once mirroring is off. Agent 31 holds four
       lines Modified from mirrored grants across the drain and evicts them
       afterwards, skipping any that an SF eviction has taken since. Their
       VictimWB copies must reach the mirror and must not be written to its
       memory.
     - ``irq.bit7``, ``mirror.stop_sent``
   * - ``mirror_abort_answers_held``
     - The fabric holds the partner's RSP to slice 0 (MirrorAck and FillFail)
       while a Fill, a Fetch of a good mirror copy and an ownership grant of
       slice 0 run, so each waits only for its MirrorAck. After
       ``IRQ.MIRROR_TIMEOUT``, which is not raised again while the answers
       stay held, slice 0 drains and must send Stop, because no transaction
       owes a record. Software writes ``CTRL.MIRROR_ABORT``, ``MIRROR_ABORT``
       is logged once, the drain ends and every request completes. The held
       answers are then released and each one is logged as
       ``RSP_UNEXPECTED``. A failing mirror read is left out, because a Fill
       that fails reads home memory and may still owe a Fetch record, which
       keeps Stop back until the abort.
     - ``irq.bit5``, ``mirror.late_answer``, ``errlog.code15``,
       ``agent.fill_data``, ``mirror.recovery_data``
   * - ``mirror_partner_reset``, ``mirror_partner_reset_s0``
     - The fabric holds the records from a home to its partner (slice 1, or
       slice 0) while a Fill and a Fetch wait behind them. After
       ``IRQ.MIRROR_TIMEOUT`` the home drains and aborts, slice 1 in a second
       write and slice 0 in the write that clears ``CTRL.MIRROR_ON``, and the
       Fill and the Fetch become home reads. The partner then turns its own
       mirroring off, which ends normally, and is reset in mid-traffic with
       fabric credits and an APB access in the first cycle after reset. The
       held records are lost with the fabric links and the traffic runs on.
       Design review row 8.
     - ``irq.bit5``, ``errlog.code15``, ``reset.apb_first_cycle``,
       ``reset.mid_traffic``
   * - ``mirror_reset_s0``, ``mirror_reset_s1``
     - Both slices turn mirroring off in mid-traffic and both drains end
       normally. One slice is then reset in mid-traffic with credits and an
       APB access in the first cycle after reset.
     - ``reset.apb_first_cycle``, ``reset.mid_traffic``
   * - ``mirror_on_during_drain``
     - After random traffic has drained, slice 0 clears ``CTRL.MIRROR_ON``
       and sets it again while the drain still runs. One Stop leaves,
       ``IRQ.MIRROR_OFF_DONE`` is raised, mirroring is on again right after
       it and the next record carries ``SNP_SEQ`` 0. Random traffic then runs
       with mirroring on and every mirror copy is checked.
     - ``irq.bit7``
   * - ``mirror_errors``
     - Forged flits, each logged once with its code and dropped: a record
       from the partner far out of sequence, in mid-traffic and while idle
       (``SNP_UNEXPECTED`` at the mirror, and no MirrorAck counts it), a
       record from a slice that is not the partner and a snoop sent to a slice
       (``SNP_UNEXPECTED``), and a MirrorAck and a FillFail that match nothing,
       with mirroring on and off (``RSP_UNEXPECTED`` at the home). A VictimWB
       copy from an agent that was never granted the line is never written to
       the mirror region, and one that arrives after Stop is dropped without a
       log entry. After Stop a record with ``SNP_SEQ`` 7 is out of sequence. ``CTRL.MIRROR_ABORT`` written while mirroring runs without a
       drain changes nothing. Traffic runs after each, so a hang fails the
       test.
     - ``errlog.code6``, ``errlog.code4``
   * - ``random_mirror_bp``, ``_jitter``, ``_hot``, ``_poison``, ``_io``,
       ``_mem_slow``
     - Random traffic with mirroring on (fills on in all but the last):
       heavy credit, agent and memory backpressure, fabric jitter of 80
       cycles, eight hot lines, random poison (Fetch, recovery and FillFail),
       a 30 % IO share (HomeWrite), and a mirror region that the memory holds
       for 16 cycles on every AR and AW while small agent caches write back
       often.
     - none
   * - ``mirror_soak_stream_delayed``
     - Design review row 5. Random traffic with fills on while both record
       streams lag 300 cycles behind the snoops and grants, so writeback
       copies reach the mirror well ahead of their records.
     - none
   * - ``mirror_soak_memory_starved``
     - Design review row 6. The memory holds every mirror-region AR and AW
       for 64 cycles, ``STARVE_BOUND`` is 64, the record streams lag 150
       cycles, and small agent caches over 512 lines evict lines granted long
       ago at a high rate, so that the mirror's data pool fills with
       writebacks. Neither role may stall for good, and every mirror copy is
       checked. The row misses the request bound of 20,000 cycles by load
       and is listed in ``dv/known_issues.txt``.
       ``mirror_soak_memory_starved_long`` runs it with the bound at 60,000.
     - none
   * - ``mirror_retry_once``
     - The traffic of ``mirror_soak_memory_starved`` with 60 operations per
       agent, so that the data buffer and the record queue run short and many
       requests are refused. Every Retry on RSP is counted per request, and a
       second Retry for one request fails the test. A resend that finds a
       resource short must wait in its park entry, as the retry rules of
       "Scilla-HN interface" give it. The request bound is 60,000 cycles,
       because the memory takes one mirror-region write per 64 cycles.
     - none
   * - ``random_mirror_starve_bound``
     - As ``mirror_soak_memory_starved`` without the held mirror region, with
       ``STARVE_BOUND`` at 1,000 cycles and slow, uneven read and write
       responses, so that the slice itself keeps mirror writes behind home
       traffic for long stretches.
     - none

In these tests a poisoned mirror-region read is expected to log
``MIRROR_FILL_FAIL`` exactly once at the mirror and at most once at the home,
which receives the FillFail. Late MirrorAcks and FillFails are expected as
``RSP_UNEXPECTED`` one for one, as they enter the home. A forged FillFail may
also log ``MIRROR_FILL_FAIL`` once at the home, because the interface counts a
FillFail received as an event of that code.

Fills at an abort
-----------------

These tests live in ``dv/top/tests_fill_abort.cpp``. They run in ``def64``
with mirroring on at slice 0 only (``+mirror_slices=1``), fills enabled, agents
16 to 23 and 30 nearby and ``MIRROR_TIMEOUT`` at 4,096 cycles (2,048 in the
random test). Agent 30 is the requester R of the directed tests. Software
aborts with one ``CTRL`` write that sets ``MIRROR_ABORT`` and clears
``MIRROR_ON`` (the failover test keeps the other bits as they read), and the
abort cycle is the cycle in which that APB write completes.

A watch on the ports follows every RdShared that enters slice 0, with its Fill
record, any forward, each DataAck that slice 0 sends for it and each FillData
that slice 1 sends for it. It fails the test when:

* a second DataAck or FillData leaves for one request;
* a Fill record leaves more than 4 cycles after the abort cycle;
* a DataAck for a Fill whose record had left by the abort is sent, without a
  FillFail before it, earlier than ``MIRROR_TIMEOUT`` cycles after the abort
  or later than ``MIRROR_TIMEOUT`` + 200 cycles. The 200 cycles cover the home
  read (40 cycles here), the data path and the APB cycle;
* a DataAck that follows a FillFail leaves later than ``MIRROR_TIMEOUT`` + 200
  cycles after the abort.

MirrorAcks that reach slice 0 after the abort are expected as
``RSP_UNEXPECTED`` one for one, and one that entered in the 8 cycles before the
abort may be logged. A FillFail for a Fill that still waits must not be logged.
Each directed test runs on until 400 cycles after the end of the wait, so a
late second answer still shows. The agents check the same rule on their own
(see `Agents`_). The timing failures are reported at the end of the test, so
a second answer that follows an early DataAck is named in the verdict.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - Stimulus and check
     - Cover points required
   * - ``mirror_abort_fill_served``
     - Agent 2 shares a line. The fabric holds the records of slice 0 while
       R's RdShared of the line sends a Fill, and software aborts 100 cycles
       later. ``IRQ.MIRROR_OFF_DONE`` must be read within 1,000 cycles, with
       ``MIRROR_ACTIVE``, ``MIRROR_DRAINING`` and ``CTRL.MIRROR_ON`` clear,
       because the drain ends at the abort. R must have no answer 300 cycles
       after the abort, when the records are released. The partner then
       serves the Fill, and R must get FillData only and the home send no
       DataAck, through the end of the wait. Agent 9 then stores to the line,
       R must lose its copy, and loads and a second store follow. All of it
       must complete before the wait would have ended, because R's CompAck
       ends the transaction.
     - ``fill_abort.sent_served``, ``fill_abort.late_mirror_ack``,
       ``errlog.code15``
   * - ``mirror_abort_fill_reset``
     - As above up to the abort. Slice 1 is reset 200 cycles after the abort
       and held in reset for 200 cycles, which drops the held record. A store
       by agent 9 issued 500 cycles later must not complete before R's answer,
       because the line stays Busy. R's only answer is the home's DataAck,
       sent between ``MIRROR_TIMEOUT`` and ``MIRROR_TIMEOUT`` + 200 cycles
       after the abort, with the model's data.
     - ``fill_abort.wait_home_read``, ``errlog.code15``
   * - ``mirror_abort_fill_unsent``
     - Agents 0 to 7 share 41 lines. With slice 1's RSP held in the fabric,
       agents 16 to 23 read 40 of them. Exactly 32 Fill records must leave,
       and the partner serves them. R's read of the last line queues behind
       the other 8 and its record must not leave. After the abort R and the 8
       other readers each get one DataAck within 500 cycles, the 32 served
       readers get nothing more, and the held MirrorAcks are logged on
       release.
     - ``fill_abort.unsent_home_read``, ``fill_abort.late_mirror_ack``,
       ``errlog.code15``
   * - ``mirror_abort_fill_fail``
     - As ``mirror_abort_fill_served`` with the mirror copy poisoned in slice
       1's memory. On release the partner answers FillFail, and the home's
       DataAck must follow it before the wait ends, unpoisoned and as the only
       answer. Exactly one FillFail reaches the home and it is not logged.
     - ``fill_abort.fill_fail_after_abort``,
       ``fill_abort.fill_fail_home_read``, ``mirror.fill_fail``,
       ``errlog.code15``
   * - ``failover_abort_fill``
     - As ``mirror_abort_fill_served``, with a failover started at slice 0
       after the Fill record has left. The open Fill keeps the drain from its
       SF walk, so agent 2 keeps its copy. After the abort
       ``FAILOVER_DRAINING`` and ``HANDED_OVER`` must read clear, and
       ``IRQ.FAILOVER_DONE`` must not be raised.
     - ``fill_abort.sent_served``, ``fill_abort.late_mirror_ack``,
       ``errlog.code15``
   * - ``random_mirror_abort_fills``
     - Six rounds of random traffic on 32 lines of slice 0, 60 operations per
       agent, with the record stream lagging 300 cycles. Each round aborts
       after 1,500 to 4,000 cycles. In even rounds slice 1 is reset 20 to 150
       cycles after the abort, never between the beats of a FillData, so that
       lagging Fill records are lost, and in odd rounds it serves what it has
       and is reset after the wait. Every
       read open at the abort must get exactly one answer. After the drain the
       harness copies the home image into the mirror region and turns
       mirroring on again. A writeback copy or HomeData that reaches slice 1
       between an abort and its reset may log one ``DAT_UNEXPECTED`` per beat.
     - ``fill_abort.sent_served``, ``fill_abort.wait_home_read``,
       ``errlog.code15``

Soak tests
==========

These tests live in ``dv/top/tests_soak.cpp`` and run in ``def64`` with
mirroring and fills on at both slices. All 32 agents issue random operations
over a pool of 96 lines of both ranges: loads and stores, and 20 % split
evenly between AMOs, RdIO and WrIO (full or partial). Direct transfer comes
from RdShared and RdOwn of owned lines, and agents 0 to 7 and 16 to 23 are
nearby, so RdShared of Shared lines is filled by the mirror. Outbound credits
come back late in 40 % of cases, agents refuse a channel in 10 % of cycles,
the fabric adds up to 40 cycles of jitter, memory adds up to 40 cycles to a
read, and both record streams lag 150 cycles, so that a turn-off or an abort
finds records and Fills on their way. ``MIRROR_TIMEOUT`` is 4,000. The
reference model checks every load, grant and IO read, and the home images
after the drain. The mirror images are checked as described in `Mirroring mode
changes and errors`_, and by the environment once mirroring is on again.
Before each mode change, agent 28 writes, writes back and reads again eight
fresh lines of the home, and those mirror copies must never be left out of
the check.

The request bound follows from the retry rules of "Scilla-HN interface". A
request is answered Retry at most once, waits for at most 31 requests parked
ahead of it on its line, and a claim ends when open transactions free what it
lacks. One transaction at these settings takes at most about 800 cycles (a
snoop round trip and a grant with CompAck of 2 x 60 cycles each, a memory
read of 80, and a record window round trip of 2 x 60 plus the 150-cycle lag,
plus late credits). That gives 32 x 800 = 25,600 cycles. A request held in
the retry list waits behind at most 255 others for 64 trackers, another
4 x 800 = 3,200 cycles, and a Fill that ends at an abort adds
``MIRROR_TIMEOUT``, so the bound is 40,000 cycles. In a failover the drain comes on top: the recall walk moves up to
64 x 16 entries through 8 eviction entries of about 200 cycles each
(25,600 cycles), and a retried request is then sent again to the new home, so
that bound is 60,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 54 24

   * - Test
     - Stimulus and check
     - Cover points required
   * - ``random_mirror_mixed_abort``
     - A home (picked by the seed) clears ``CTRL.MIRROR_ON`` in mid-traffic,
       and writes ``CTRL.MIRROR_ABORT`` up to 40 cycles after its Stop has
       left, before Stop can reach the partner. ``MIRROR_ABORT`` is logged
       once, ``IRQ.MIRROR_OFF_DONE`` must come before Stop reaches the mirror,
       and every MirrorAck that enters that home more than 4 cycles after the
       ``CTRL`` write has completed must be logged as ``RSP_UNEXPECTED`` (one
       entering earlier may be). Every record left before the abort, so the
       settled mirror copies must match once the traffic drains. After a resync
       the other home turns mirroring off with a normal drain in mid-traffic,
       exactly one Stop leaves, and its settled copies are checked. Mirroring
       then comes on again at both slices and traffic runs 3,000 cycles more.
     - ``soak.late_mirror_ack``, ``soak.turned_on_again``, ``errlog.code15``,
       the mixed-traffic points below
   * - ``random_mirror_mixed_partner_reset``
     - A slice is reset in mid-traffic after the reset rule of "Scilla-HN
       interface" has been kept. The slice to be reset first turns its own
       mirroring off with a normal drain. Its partner then clears
       ``CTRL.MIRROR_ON`` and aborts in the same write, which drops the
       partner's unsent records, so none of the partner's mirror copies is
       checked. The reset comes 300 cycles after the abort, within
       ``MIRROR_TIMEOUT`` of it, with requests open at the slice and an APB
       access in the first cycle after it. Both status bits must read clear.
       The settled copies of the reset slice's range in its partner's memory
       are checked after the traffic drains, then mirroring comes on again at
       both slices.
     - ``reset.mid_traffic``, ``reset.apb_first_cycle``,
       ``soak.turned_on_again``, ``errlog.code15``, the mixed-traffic points
   * - ``random_failover_mixed``, ``_s1``
     - ``failover_random`` with the mixed traffic above and slice 0 failing
       (slice 1 in ``_s1``), with every check of `Failover`_, and traffic on
       both ranges at the promoted slice for 6,000 cycles after the handover.
       The old home keeps its mirror role until the promoted slice's drain has
       retired Stop, so its mirror copies of the promoted range must match the
       model for every line that was not Exclusive when the Handover reached
       the partner and did not change later. The promoted range's pool lines
       are replaced at that point, and eight lines settled before the traffic
       must be among those checked.
     - ``failover.done``, ``agent.redirect_after_retry``, the mixed-traffic
       points

The mixed-traffic points required in each soak are ``agent.fill_data``,
``agent.issue.amo``, ``agent.issue.wrio_partial``, ``agent.issue.rdio``,
``mirror.rec.home_write``, ``mirror.rec.fill``, ``mirror.rec.owner_snoop``,
``agent.fwd_data.S``, ``agent.fwd_data.E`` and ``agent.victim_dirty``.

Retry list, atomics and direct transfer
=======================================

These tests live in ``dv/top/tests_features.cpp``. The retry-list tests run in
the minimal build and arm the progress timeout below the request bound, so that
a request stuck at the home fails the test through its ``TRK_TIMEOUT`` log
entry or its bound. The others run in the default build.

.. list-table::
   :header-rows: 1
   :widths: 22 54 24

   * - Test
     - Stimulus and check
     - Cover points required
   * - ``retry_mix``, ``_s302``, ``_s303``
     - Two hot lines are kept Busy by an owner whose answers wait in the
       fabric. Thirty agents store to both, so 30 requests park and the rest
       are held or refused in S4. Slow misses (memory at 4,000 cycles) then
       take every tracker with agent 0 at its limit of 8. The owner is
       released while the misses still hold the trackers, so RetryGrants and
       resends arrive while headers are held. Every request must complete,
       and no ``RSV_TIMEOUT`` or ``TRK_TIMEOUT`` may be logged
       (``PROGRESS_TIMEOUT`` 24,000, six memory latencies). The hot requests
       are all stores, so every hand-over goes from owner to owner without
       a memory read.
     - ``port.retry``, ``port.retry_grant``, ``req.resend``,
       ``retry.trackers_all_busy``, ``retry.resend_while_trackers_busy``
   * - ``hot_full_load``, ``_s304``, ``_256``
     - 32 agents at 8 open requests each on one slice, 20 or 30 percent of
       them to two to eight hot lines and the rest random misses, with
       stores, evictions and (in ``_s304``) IO and late credits. In the
       64-set build the agents keep 16 lines each, so that SF evictions do not
       limit the load. ``PROGRESS_TIMEOUT`` is 4,000, and 20,000 in ``_s304``,
       where one agent's pulled IO data can wait behind its own victims in a
       saturated DAT link. ``STATUS.OPEN_TRACKERS`` is sampled every 128
       cycles.
     - ``retry.trackers_all_busy``, ``park.same_line_arrival``
   * - ``retry_wait_bound``
     - Reads of distinct random lines from 32 agents at 8 open each, with
       caches of 8 lines so that no set fills and no line is evicted. No
       request can then be refused, so any Retry fails the test. A read's
       tracker is seen as the AR of its line. Between its arrival and its AR,
       at most (p + 1) x 31 + 63 younger reads may get theirs, where p is the
       number of its agent's older reads still waiting (see `Open points`_).
     - none
   * - ``throughput_mirror``, ``_two_open``
     - As ``throughput`` and ``throughput_two_open`` in ``def256`` with
       mirroring on, the target as specified.
     - none
   * - ``amo_ops``, ``amo_minmax``
     - Every operation from agent 0 on a word first set by SWAP: ADD across
       the sign and carry edges, AND, OR, XOR, SWAP, CAS that succeeds and
       fails, and SMIN, SMAX, UMIN, UMAX for every pair of 0x8000...,
       0x7FFF..., 0 and all ones. The holders rotate among the requester as
       owner, the requester as a sharer, another owner with dirty data in
       another word, no holder, and other sharers. The old value, the new
       word (computed in the test apart from the model), every copy ending
       Invalid and the whole memory line are checked after each AMO. Each AMO
       must write its line once, with the strobes of its word alone, or of the
       whole line over an owner's dirty data, also for a failing CAS, and
       AMO_RESP may leave only after that write's response.
     - ``amo.from_<holding>`` for each holding
   * - ``amo_contend``
     - All 32 agents ADD and XOR into two words of four lines, with loads and
       stores to the same lines in between. Each word must end as its initial
       value plus the sum, or XOR, of every operand.
     - none
   * - ``amo_mirrored``
     - AMOs on mirrored lines from each holding. Each sends a HomeWrite
       record and the mirror copy equals the model after each AMO and after
       the drain.
     - none
   * - ``amo_errors``
     - An AMO with address bits 2:0 not zero, with an operation code above 9,
       and an ADD with ``REQ_OPB`` set, each answered ERR_RESP ``MALFORMED``.
       An AMO on poisoned memory with no owner, and with a clean owner,
       answered with ``RSP_POISON`` and the word read, memory not written. An
       AMO over a dirty owner and poisoned memory, answered from the owner's
       data. An AMO whose invalidation meets the owner's VictimWB.
     - ``snoop.victim_sent_answer``, ``poison.amo_response``
   * - ``dct_rdshared_clean``, ``_dirty``
     - RdShared to a line held E or M by another agent. The owner gets DgdFwd
       and keeps S, the requester gets FwdData in S, memory is not read, and
       memory holds the owner's data.
     - ``snoop.dgd_fwd.E`` or ``.M``
   * - ``dct_rdown_clean``, ``_dirty``
     - RdOwn of a line held E or M. FwdData in E, or in M for dirty data of a
       line that is not mirrored, memory is not read, and the owner ends
       Invalid. The requester drops the line and memory must then hold the
       data.
     - ``snoop.inv_fwd.E`` or ``.M``
   * - ``dct_upgrade_lost``
     - An Upgrade held in the fabric finds another owner and is served as
       RdOwn by FwdData in M.
     - ``upgrade.served_as_rdown``
   * - ``dct_victim_cross``
     - The owner's VictimWB is held while InvFwd or DgdFwd reach it. The owner
       answers victim-sent and the home grants OwnAck or DataAck itself.
     - ``snoop.victim_sent_answer``
   * - ``dct_owner_lost``
     - The requester of a forward drops the line at once. Its VictimWB is
       held while the next forward reaches it, or its CompAck is held so
       that the victim reaches the home first.
     - ``snoop.victim_sent_answer``
   * - ``dct_mirrored``
     - InvFwd and DgdFwd of dirty mirrored lines. FwdData in E or S, memory
       and the mirror copy hold the owner's data.
     - none
   * - ``random_def_*``
     - Random traffic of the default build on fixed seeds with AMOs in the IO
       share, so that lines move between owners by forwards: a 64-line pool,
       a hot 8-line pool, heavy backpressure, mirroring on and random poison.
     - none

Every test of the default build also relies on the agent checks: InvFwd and
DgdFwd reach only the owner, one agent in the vector, with ``SNP_FWD_STATE`` S
for DgdFwd and E for InvFwd, a forward's FwdData matches the grant rules, no
grant of a mirrored line is in M, and FwdData appears only in a build with
direct transfer.

Failover
========

These tests live in ``dv/top/tests_failover.cpp`` and run in ``def64`` with
mirroring on at both slices. The failing home is slice 0 unless a test says
otherwise, and its partner is the new home. A watch on both slices' ports
applies the rules of the failover drain to every request that enters the old
home:

* A request (other than CleanEvict) that arrives 3 or more cycles after the
  ``CTRL.FAILOVER_START`` write completes must get Retry as its first answer.
  The 3 cycles cover the register write and the ingress stage.
* No RetryGrant leaves the old home later than 64 cycles after the start and
  before the handover or an abort. A RetryGrant decided before the start may
  still wait in egress for an RSP credit, and its resend is then answered
  Retry.
* ``WRONG_HOME`` leaves only after the handover. After the handover the old
  home sends no grant, UpgradeAck, WrPull, AMO_RESP, forward or Fill record,
  and no Retry later than 10 cycles after the MirrorAck of Handover.
* Exactly one Handover record leaves, only from the failing home and only in
  its drain, and no record follows it. ``IRQ.FAILOVER_DONE`` is raised only by
  the old home, once, after the handover.

When the Handover reaches the partner, the mirrored-bit and record-order checks
pause until the partner's own mirroring drain has raised
``IRQ.MIRROR_OFF_DONE``, because the promoted slice turns mirroring off as if
software had cleared ``CTRL.MIRROR_ON``. Until the partner's Stop has retired
at the old home's mirror, one ``DAT_UNEXPECTED`` per beat of a writeback copy
there is allowed, as in the mirroring drain tests.

After the handover the tests read ``HANDED_OVER`` set on the old home, with
``FAILOVER_DRAINING``, ``MIRROR_ACTIVE``, ``MIRROR_DRAINING``, ``PROMOTED`` and
``CTRL.MIRROR_ON`` clear. On the partner they read ``PROMOTED`` set, with
``HANDED_OVER``, ``FAILOVER_DRAINING`` and ``CTRL.MIRROR_ON`` clear. Once the
partner's drain has ended, its ``MIRROR_ACTIVE`` and ``MIRROR_DRAINING`` must be
clear and ``PROMOTED`` still set.

.. list-table::
   :header-rows: 1
   :widths: 22 54 24

   * - Test
     - Stimulus and check
     - Cover points required
   * - ``failover_mid_traffic``, ``_s1``
     - Slice 0 fails, or slice 1 in ``_s1``. Random traffic on both ranges, with four hot lines and 24 lines of one
       SF set of the home, so requests park and the SF evicts. Random traffic
       pauses while 124 misses of distinct lines from 31 agents, with the
       home's memory at 3,000 cycles, take all 64 trackers. It then resumes, and the
       failover starts 200 cycles later with requests held in the retry list.
       Agent 31 evicts four dirty lines of the home right after the start.
       They are picked outside the crowded SF set, because an SF eviction
       there would take them away before the start. A held line that an SF
       eviction of another set has already taken is skipped, and the test
       fails if none is left to evict.
       An SF eviction must have been sent before the start, records must
       leave during the drain and the walk must back-invalidate. At least one
       request that arrived before the start must be answered Retry, and at
       least one must run to its end. After the handover agent 31, which has
       not heard of it, reads a new line of the old range and must be sent to
       the new home by ``WRONG_HOME``. Traffic runs 3,000 cycles more, and
       every request completes, the retried ones at the new home.
     - ``failover.retry_to_new_request``,
       ``failover.retry_grant_after_handover``, ``agent.redirect``,
       ``agent.redirect_after_retry``, ``park.same_line_arrival``,
       ``agent.victim_dirty``, ``failover.done``
   * - ``failover_retry_list``, ``_s1``
     - Design review row 24, with slice 0 or slice 1 failing. With the
       home's memory at 3,000 cycles, 87 misses from 29 agents take every
       tracker, and an RdOwn of a line whose last value another agent wrote
       back waits in the retry list (no answer for 300 cycles, 64 trackers
       open). After the start it must be answered
       Retry while the trackers are still busy, and the old home must not read
       that line again. Its answers must be, in order, Retry, RetryGrant and
       ``WRONG_HOME`` from the old home and OwnAck from the new one, with one
       resend to the old home and one new request to the new home. The owner
       then stores, a second agent's RdOwn must take the line from it at the
       new home, and reads must see both stores.
     - ``failover.retry_to_earlier_request``
   * - ``failover_poison``
     - Five reads and one RdOwn of lines with written-back values are in
       flight (home memory at 800 cycles) when the failover starts, and each
       read returns a poisoned beat (``+garble_poison=1``). Each must be
       repaired by a Fetch of the partner's mirror copy during the drain. At
       least six Fetch records and six RecoveryData lines must leave, no agent
       may get a poisoned line and no ``POISON_FORWARDED`` may be logged. The
       lines are read again at the new home after the handover.
     - ``mirror.recovery_data``
   * - ``failover_poison_victim_pool``
     - As ``mirror_poison_victim_pool`` in the failover drain. Agent 4's victim
       copy is held on its way to slice 1 and slice 1 holds its mirror writes
       at AW. A read of the line with the home's memory at 600 cycles is open
       when the failover starts, its home read comes back poisoned, and the
       Fetch must wait for the victim copy and then for the victim's write.
       The read gets the victim's data without poison, the old home's copy is
       rewritten with it, the handover finds it in the new home's image, and
       a later read at the new home returns it.
     - ``mirror.recovery_data``
   * - ``failover_threshold``
     - ``ERR_THRESHOLD`` is 3 at the home. A read with both beats poisoned
       must count ``MEM_POISON`` 2, and a SLVERR read and a DECERR read one or
       two events each. With no single counter at 3 no failover may start.
       The next poisoned beat brings ``MEM_POISON`` to 3, and
       ``FAILOVER_DRAINING`` must be read set within 400 cycles. The read that
       reached the threshold is repaired, the handover follows, and traffic on
       both ranges runs afterwards.
     - none
   * - ``failover_abort_partner_reset``
     - The records from the home to its partner are held in the fabric and the
       failover starts in mid-traffic. After ``IRQ.MIRROR_TIMEOUT`` the
       partner must not be promoted, and software writes
       ``CTRL.MIRROR_ABORT``. ``MIRROR_ABORT`` is logged once,
       ``FAILOVER_DRAINING``, ``HANDED_OVER`` and ``CTRL.MIRROR_ON`` read
       clear, ``IRQ.MIRROR_OFF_DONE`` is raised and ``IRQ.FAILOVER_DONE`` is
       not. The partner turns its own mirroring off and is reset in
       mid-traffic. Requests retried in the drain must be served by the old
       home afterwards, and no ``WRONG_HOME`` may appear.
     - ``reset.apb_first_cycle``, ``reset.mid_traffic``, ``errlog.code15``
   * - ``failover_home_reset``
     - As above up to the abort. The partner then turns its mirroring off,
       traffic moves to the partner's range, every agent flushes the old
       home's lines, and each touched line of the old home must hold the model
       value in its memory. The old home is reset with an APB access in the
       first cycle after reset. It must read ``HANDED_OVER``, ``PROMOTED``,
       ``FAILOVER_DRAINING`` and ``MIRROR_ACTIVE`` clear and ``CTRL`` zero, and
       must grant again when traffic on both ranges resumes.
     - ``reset.apb_first_cycle``
   * - ``failover_refused``
     - Starts that must each log one ``FAILOVER_REFUSED`` and change no
       status: while mirroring drains (MirrorAcks held, so Stop waits), while
       mirroring is off, a second start in the failover drain, and a start in
       the old home and in the promoted slice after the handover. Clearing
       ``CTRL.MIRROR_ON`` in the failover drain must not start a mirroring
       drain, and after the handover neither slice may take
       ``CTRL.MIRROR_ON``. A slice that still serves must keep granting after
       a refused start. Five refusals in all. ``failover_refused_s2607`` runs
       the same row with seed 2607, in which the MirrorAcks are held with the
       window full while a parked request holds the claim for record room.
     - none
   * - ``failover_random_s1`` to ``_s3``
     - Random traffic on both ranges and a failover at a random cycle between
       1,000 and 8,000, of slice 1 (picked by the seed in ``_s1`` and ``_s3``)
       or slice 0 (``_s2``). Traffic runs by time
       until 4,000 cycles after the handover. The runs use heavy backpressure
       (``_s1``), a jittery fabric with fills (``_s2``) and a 16-line hot pool
       with IO and AMOs (``_s3``).
     - ``failover.done``

Failover at both slices
-----------------------

Slice 0 has strap id 0 and slice 1 strap id 1, so slice 0 is the one whose
failover must complete. Agents 0 to 30 run random traffic on a 64-line pool of
both ranges from 2,000 cycles before the first start until 3,000 cycles after
the outcome. A watch on both slices' ports fails the test when:

* slice 1 hands its range over, or a slice grants, forwards or fills a line of
  its own range after handing it over, or of its partner's range before it has
  taken the partner's Handover and while it has refused none since;
* a request that reaches a slice 3 or more cycles after its start and before
  the end of its drain gets anything but Retry first, or a RetryGrant leaves
  a draining slice more than 64 cycles after its start;
* a slice sends a second Handover, one after a refusal or outside its own
  failover, or HandoverRefused with no Handover to answer;
* a HandoverRefused reaches a home with an ``RSP_CREDITS`` other than its
  count of unretired records, or leaves records of the home unretired at the
  mirror;
* ``STATUS.FAILOVER_DRAINING`` of the refused home still reads set more than
  40 cycles after the HandoverRefused reached its port (read back to back
  over APB until it clears);
* ``IRQ.MIRROR_TIMEOUT`` is raised, or ``IRQ.FAILOVER_DONE`` by a slice that
  has not handed over.

The drain of slice 1 ends, when it yields, in the cycle in which slice 0's
Handover retires there, which the ports do not show. The watch therefore
applies the drain rule at slice 1 only to requests that arrive before slice
0's Handover does.

After the outcome the test reads slice 0 ``HANDED_OVER`` set with
``PROMOTED``, ``FAILOVER_DRAINING`` and ``MIRROR_ACTIVE`` clear, and slice 1
``PROMOTED`` set with ``HANDED_OVER``, ``FAILOVER_DRAINING``,
``MIRROR_ACTIVE`` and ``MIRROR_DRAINING`` clear once its own mirroring drain
has raised ``IRQ.MIRROR_OFF_DONE``. ``CTRL.MIRROR_ON`` reads zero at both.
Slice 0 raises ``IRQ.FAILOVER_DONE`` once and logs no ``FAILOVER_REFUSED``.
Slice 1 raises ``IRQ.FAILOVER_REFUSED`` once and logs exactly one
``FAILOVER_REFUSED`` naming slice 0 with a zero address, with ``ID`` 1 when
slice 0 answered its Handover with HandoverRefused and ``ID`` 2 when it
yielded before sending one. Every Handover of slice 1 that reached slice 0
must have been refused. Both ranges must then have slice 1 as their home: a
RdShared of a line of each range sent to slice 0 is answered ``WRONG_HOME``
naming slice 1, and a read of each range is granted by slice 1. The handover
check and the final check of the reference model read every line of slice 0's
range in slice 1's mirror region.

.. list-table::
   :header-rows: 1
   :widths: 22 54 24

   * - Test
     - Stimulus and check
     - Cover points required
   * - ``failover_both_same_cycle``
     - ``CTRL.FAILOVER_START`` is written to both slices in the same cycle.
     - none
   * - ``failover_both_skew``, ``failover_both_skew_low_first``
     - Slice 1 starts 300 cycles before slice 0, or slice 0 starts 250 cycles
       before slice 1.
     - none
   * - ``failover_both_skew_drain``, ``failover_both_skew_drain_low_first``
     - One slice starts alone (slice 1, or slice 0 in ``_low_first``). Its
       Handover is held in the fabric as it leaves, the other slice starts
       then, and the Handover is released 40 cycles after that start has been
       read back as ``FAILOVER_DRAINING``. Slice 1 must log ``ID`` 1 when it
       started first, and ``ID`` 2 with no Handover of its own when slice 0
       did.
     - none
   * - ``failover_both_crossing``
     - Both slices start in the same cycle and each Handover is held in the
       fabric as it leaves. When both have left, they are released in the
       same cycle, so both are in flight at once. Slice 1 must log ``ID`` 1.
     - none

Every one of these tests checks the drain rule of "Scilla-HN interface"
("Failover"): a request that arrives in a slice's drain is answered Retry, or
served only after the drain has ended. A yielding or refused slice ends its
drain in a cycle that only ``STATUS`` shows, so from the moment the partner's
Handover or the HandoverRefused reaches it the test reads ``STATUS`` back to
back, and a serve fails once a later read still shows ``FAILOVER_DRAINING``.
Each test requires the point ``failover.both_done`` itself, so it is not
repeated among the required points of the coverage run.

Three rows of the outcomes in "Scilla-HN interface" ("Failover at both
slices") have no top-level test yet: a start at slice 1 taken in the cycle in
which slice 0's Handover retires there or while slice 1 still holds it, a
second start at slice 1 after its refused one, and an abort of slice 0's
failover after it has refused slice 1's Handover.

Stress under a refusing memory
------------------------------

These tests were picked from random sweeps of the random, mirroring, failover
and soak tests over new seeds in both builds, with the memory and buffer knobs
turned up: mirror-region AR and AW held for up to 128 cycles
(``+mirror_stall``), ``STARVE_BOUND`` from 4 to 20,000 cycles, slow and uneven
reads, ready backpressure, small agent caches that evict often, a high store
and IO share, and few lines so that requests collide. A failing configuration
is kept as it failed. The passing ones are those whose agents were answered
Retry most often per completed request, which means that trackers, data buffer
lines or eviction entries ran short for long stretches, and that still run in
about two minutes.

.. list-table::
   :header-rows: 1
   :widths: 22 54 24

   * - Test
     - Stimulus and check
     - Cover points required
   * - ``failover_random_mirror_stall``
     - Failover of slice 1 under traffic on eight lines with 90 % stores, a
       30 % IO share, agent caches of 8 sets of 2 ways, fills on, every
       mirror-region AR and AW held for 64 cycles and ``STARVE_BOUND`` at 4.
       After the handover the promoted slice 0 turns its own mirroring off and
       must send no record behind its Stop. The row misses the request bound
       of 20,000 cycles by load and is listed in ``dv/known_issues.txt``.
       ``failover_random_mirror_stall_long`` runs it with the bound at
       60,000, so that its end-of-run checks run.
     - ``failover.done``
   * - ``failover_mirror_backlog``
     - Failover of slice 1 under the default random traffic, with every
       mirror-region AR and AW held for 16 cycles and ``STARVE_BOUND`` at its
       reset value of 64. Slice 0 goes on serving the agents, and their
       writeback copies keep slice 1's mirror region as busy as the memory
       allows, so slice 1 always has a starved mirror request waiting. Its home
       requests must still go on their turns, so that the drain ends with
       Handover and no tracker logs ``TRK_TIMEOUT``.
     - ``failover.done``
   * - ``stress_def_bp_poison``
     - Random traffic of the default build with mirroring on, memory ready
       low in 60 % of cycles and reads 80 to 180 cycles late, 5 per mille of
       read beats poisoned, half the fabric credits returned late and agents
       that refuse a channel in 30 % of cycles. About 70 Retry answers per 100
       completed requests.
     - none
   * - ``stress_def_small_caches``
     - Random traffic of the default build over 512 lines with agent caches of
       8 sets of 2 ways that evict in 30 % of cycles, 60 % stores, a 30 % IO
       share and ``STARVE_BOUND`` at 4, so that mirror traffic often goes
       ahead of home traffic.
     - none
   * - ``stress_mirror_pool_full``
     - Mirroring test traffic with fills on, 90 % stores over 512 lines,
       caches of 4 sets of 4 ways that evict in 30 % of cycles and reads up to
       440 cycles late, so that writeback copies fill the mirror's data pool
       and the DAT inputs wait for credits for about 1,000 cycles.
     - none
   * - ``stress_min_io_evict``, ``stress_min_poison_evict``
     - Random traffic of the minimal build with slow memory and a 30 % IO
       share, or with poisoned read beats and caches of 4 sets of 4 ways that
       evict often. About 70 Retry answers per 100 completed requests.
     - none

A second sweep took the default build at 64 sets with mirroring on and ran
the mirroring and failover tests themselves rather than the plain random
test: ``mirror_random``, ``random`` with mirroring on, ``failover_random`` at
each slice, the four tests of failover at both slices, ``mirror_off_mid_traffic``,
``mirror_abort_answers_held`` and the mixed soak tests, on the ``def64`` build of
``make top-build``, two seeds at a time. Each seed drew every knob on its own. Memory reads
took 20 to 120 cycles plus up to 40, 100 or 400 more, ready was low in 30 or
60 % of cycles, and mirror-region AR and AW were held for 16 to 128 cycles
with ``STARVE_BOUND`` at 4, 16, 64 or 1,000. Agent caches had 4 or 8 sets of
2 or 4 ways, the pool held 8 to 512 lines with 30 to 90 % stores and up to
30 % IO and atomics, and fabric credits, agent inputs, fabric jitter (up to
80 cycles), record lag, fills with a random nearby mask and poisoned read
beats were each turned on for part of the seeds. ``failover_random`` ran with
``+latest_start=5000 +run_after=2500`` and the tests of failover at both slices
with ``+run_after=2000``, so that a seed took one to six minutes. Five runs
whose knobs the test refuses are not counted: fills off or no IO share for a
soak test that requires fills and atomics, a nearby mask without agent 30 for
``mirror_abort_answers_held``, and no record lag for
``random_mirror_mixed_abort``, whose abort must find Stop in flight.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 36

   * - Test
     - Seeds
     - Passed
     - Failures
   * - ``mirror_random``
     - 16
     - 12
     - 2 hot line (request bound), 2 request bound, mirror region held
   * - ``random``, mirroring on
     - 10
     - 9
     - 1 request bound, mirror region held
   * - ``failover_random``, slice 0
     - 15
     - 12
     - 3 home starved (``TRK_TIMEOUT``)
   * - ``failover_random``, slice 1
     - 8
     - 7
     - 1 home starved (``TRK_TIMEOUT``)
   * - ``failover_both_same_cycle``
     - 2
     - 2
     - none
   * - ``failover_both_skew``
     - 6
     - 3
     - 2 home starved (``TRK_TIMEOUT``), 1 testbench, mended
   * - ``failover_both_skew_drain``
     - 5
     - 4
     - 1 no request in one drain
   * - ``failover_both_crossing``
     - 6
     - 6
     - none
   * - ``mirror_off_mid_traffic``
     - 1
     - 1
     - none
   * - ``mirror_abort_answers_held``
     - 1
     - 0
     - 1 ``IRQ.MIRROR_TIMEOUT``, mirror region held
   * - ``random_mirror_mixed_abort``
     - 3
     - 2
     - 1 testbench, mended
   * - ``random_failover_mixed``, slice 1
     - 1
     - 0
     - 1 home starved (``TRK_TIMEOUT``)
   * - All
     - 74
     - 58
     - 16

The failures fall into these groups:

* A mirror region held 16 cycles or more with ``STARVE_BOUND`` at 64 or below
  can starve the home, as in ``failover_mirror_backlog``. Seven seeds of the
  failover tests, with mirror-region requests held 32 to 128 cycles and
  ``STARVE_BOUND`` at 4, 16 or 64, logged ``TRK_TIMEOUT`` at the failing
  slice or at its partner. In one of them (``random_failover_mixed``, held
  128 cycles) the tracker had been open since before the failover started,
  which suggests that mirrored traffic without a failover can starve the same
  way. Two of the
  seven were traced (one with the hold cut to 16 cycles), and in both the
  failing slice issued only mirror-region requests for the 20,000 cycles
  before the time-out. Three ``random`` and ``mirror_random`` seeds with
  mirror regions held 64 or 128 cycles and reads up to 440 or 520 cycles
  late went past the request bound of 20,000 cycles. The other seeds of this
  group were not traced. The whole sweep ran before the memory master gave
  home and starved mirror requests turns. With the turns,
  ``failover_mirror_backlog`` passes, and the other seeds of this group
  were not run again.
* Two faults of the testbench, both mended. A writeback copy that reached the
  mirror after Stop and before Stop retired was logged, as the interface
  gives it, but the watches allowed it only before Stop arrived. The soak
  tests' settled lines were evicted one by one, and with agent caches of 2
  ways a line evicted by a later store of the same list made the eviction
  wait until the issue time-out.
* Two ``mirror_random`` seeds on eight lines with 80 cycles of fabric jitter
  and slow or refusing memory, and no mirror region held, went past the
  request bound of 20,000 cycles with an AMO and an Upgrade of a hot line.
  The AMO waited 6,600 cycles for its Retry and 9,800 more for its
  RetryGrant. Both seeds pass with the bound at 60,000. With 31 requests of
  a line parked ahead of one, the retry rules allow more than 20,000 cycles
  at these settings, and the wait behind hot lines is already a known issue.
* One ``mirror_abort_answers_held`` seed with the mirror region held 64 cycles
  saw ``IRQ.MIRROR_TIMEOUT`` raised while the partner still answered. The
  test sets ``MIRROR_TIMEOUT`` to 1,500 cycles, and a partner whose mirror
  writes are held that long may go 1,500 cycles without a MirrorAck, so the
  test's premise does not hold there. It was not traced.
* One ``failover_both_skew_drain`` seed on eight lines saw no request reach
  slice 1 in its drain, which ended at once when slice 1 yielded. The test
  requires a retried request in both drains, so that seed can not pass.

No seed showed a record after Stop, the signature of
``failover_random_mirror_stall``.

Mirror data pool
----------------

The mirror's 64 descriptors take every writeback copy and every HomeData, and
"Scilla-HN architecture" ("Ordering engine") says that the pool never blocks
DAT in for good. These tests fill the pool with more copies than it has
descriptors while a HomeWrite record waits for HomeData that is queued on DAT
behind them. Each prints how long the mirror's DAT input went without a credit.
The first three keep a steady stream, so the pool drains once memory takes the
writes again. The others bring copies that no record will take, because the
snoop that caused them was decided after a drain had started, while Stop waits
behind the last HomeWrite.

.. list-table::
   :header-rows: 1
   :widths: 22 54 24

   * - Test
     - Stimulus and check
     - Cover points required
   * - ``mirror_pool_full_home_write``
     - Agents 0 to 23 each write back four dirty lines of slice 0 at once while
       slice 1 holds every mirror-region write at AW. Once slice 1's DAT input
       has gone 64 cycles without a credit, four agents each start an AMO and
       a WrIO of slice 0, and the hold lasts 3,000 cycles more. A second round
       slows the mirror writes to 96 cycles each instead. Every request must
       end, the eight HomeWrite records must each get their HomeData at the
       mirror and every record must retire, and the mirror copies must match
       the model. The DAT input must have been refused for half the hold in
       the first round and 1,000 cycles in the second.
     - ``mirror.home_data``
   * - ``mirror_pool_full_early_copies``
     - The record stream to slice 1 lags 1,500 cycles while agents take 72
       fresh lines and write each back as soon as they hold it, so the victim
       copies wait for their Grant records. AMOs add HomeData that waits for
       its HomeWrite, and 48 more copies wait at the held AW. At least 16
       victim copies must reach the mirror ahead of their Grant record, every
       line must be granted and every record retired after the release, and
       the mirror copies must match the model. The count of early copies
       depends on the seed. With seed 3102 on the command line only 15 came
       ahead of their Grant record and the run fails that check, although
       every request ended and the DAT input was refused for 7,235 cycles.
     - none
   * - ``failover_recall_pool_held``
     - Agents 0 to 27 hold 112 dirty lines of slice 0. Slice 1 holds its
       mirror-region writes, an AMO of slice 0 reads memory for 1,500 cycles,
       and slice 0 fails over while the owners drop 84 of the lines, so the
       AMO's HomeData comes behind their copies and the recall walk takes the
       other 28. Slice 1's DAT input must go 200 cycles without a credit,
       there must be no handover in the 3,000 cycles of the hold, and after
       the release the handover and the promoted slice's drain must complete
       and the old range must read back at the new home.
     - ``failover.done``
   * - ``mirror_off_late_copies``
     - Agents 0 to 23 hold 96 dirty lines of slice 0 with the mirrored mark.
       An AMO of slice 0 reads memory for 2,500 cycles when mirroring of slice
       0 is turned off, so Stop waits for its HomeWrite, and its HomeData is
       held in the fabric until the AMO has been answered and 1,500 cycles
       have passed. Six readers then read the 96
       lines, and each owner's DgdWB copy goes to slice 1 with no record to
       match. At least 72 such copies must be sent, the drain must end with
       one Stop and every record retired, and mirroring must come back on,
       fill the pool again against held mirror writes with an AMO and a WrIO
       behind it, and leave the mirror copies matching the model.
     - none
   * - ``failover_late_copies`` and ``_s1``
     - As ``mirror_off_late_copies`` at a handover, in both directions. The
       failing slice's Handover is held in the fabric while the partner
       starts an AMO whose read takes 2,500 cycles, so the partner's drain
       after its promotion sends that AMO's HomeWrite and then Stop to the
       old home. Readers then read 96 lines of the partner's range that
       agents hold dirty, and the DgdWB copies go to the old home with no
       record to match. The handover and the promoted slice's drain must
       complete, and traffic on both ranges must then run at the promoted
       slice.
     - ``failover.done``
   * - ``mirror_off_window_full`` and ``_32``
     - AMOs of fresh lines of the home (40, or 32 in ``_32``) read memory for
       3,000 cycles, and mirroring of the home is turned off once every read
       has been issued. Six readers then read 80 lines that agents 0 to 19
       hold Modified with the mirrored mark, so the DgdWB copies fill the
       mirror's pool. The AMOs' HomeWrite records come later and fill the
       window, and their HomeData waits behind the copies. In the 40-AMO row
       the home's DAT flits to the mirror are held in the fabric until the
       mirror's DAT input has taken nothing for 200 cycles. The run prints
       the HomeWrite records sent, the records unretired and when the window
       first held 32, when Stop left, and what waits for the mirror's DAT
       input. At least 64 copies must be sent, the drain must end with one
       Stop and every record retired, and every AMO must get its HomeWrite
       record. Both rows fail (known issues). Stop never leaves, and an AMO's
       tracker logs ``TRK_TIMEOUT``.
     - none
   * - ``mirror_off_set_kept``
     - Agents 0 to 19 hold 14 lines in each of five SF sets of the home
       Modified with the mirrored mark (70 lines). An AMO and then five
       RdOwns of fresh lines, one in each crowded set, read memory for 2,500
       cycles, and mirroring of the home is turned off. Six readers read the
       70 lines, so the DgdWB copies fill the mirror's pool, and the home's
       DAT flits to the mirror are held in the fabric until Stop has left
       behind the HomeWrite and the five Grant records. The checks are those
       of ``mirror_off_window_full``, with exactly five Grant records after
       the RdOwns. The row fails (known issues), because the sweep keeps
       every copy in the set of a Grant ahead of Stop. An AMO's tracker logs
       ``TRK_TIMEOUT`` with 7 records unretired.
     - none
   * - ``mirror_off_set_apart``
     - As ``mirror_off_set_kept`` with the RdOwns in five other sets, so that
       no record ahead of Stop names a set of the copies. The sweep must drop
       the copies and the drain must end. It serves as the control for
       ``mirror_off_set_kept``.
     - none

Random sweeps of the minimal build and with mirroring off
---------------------------------------------------------

A second sweep ran the ``random`` and ``hot_full_load`` tests on new seeds in
``min64``, and in ``def64`` with ``+mirror_on=0``, so that atomics and direct
transfer take part but no record is sent. It also ran ``random`` in a minimal
build with ``SF_SETS`` at 8, the fewest sets that "Scilla-HN interface"
allows, made for the sweep alone and not one of the builds of
``dv/top/top.mk``. Its SF holds 128 entries against up to 2,048 lines in the
agents' caches, so most misses evict an SF victim. Each seed drew its knobs
from the values below, and a run that took more than 10 minutes of wall clock
was stopped.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Knob
     - Values drawn
   * - Agent caches (``+agent_sets``, ``+agent_ways``)
     - 1 to 64 sets of 1 to 8 ways
   * - Address pool (``+lines``)
     - 1 to 4,096 lines, and in ``hot_full_load`` 1 to 8 hot lines taking
       10 to 50 % of the requests. On 1 to 3 lines only 4 to 16 agents ran,
       so that a run ends in time, except in the first two such runs.
   * - Operations (``+store``, ``+io``, ``+evict``, ``+issue``)
     - 10 to 90 % stores, 0 to 40 % IO (RdIO, full and partial WrIO, and
       AMOs in ``def64``), 0 to 30 % evictions, issued in 20 to 100 % of
       cycles. At 100 % with reads of 200 to 600 cycles every agent keeps 8
       requests open.
   * - Memory (``+mem_latency``, ``+mem_latency_rand``, ``+mem_bp``,
       ``+mem_poison``, ``+mem_interleave``)
     - Reads of 10 to 600 cycles plus up to 400 at random, every ready low
       in up to 85 % of cycles, up to 50 per mille of read beats poisoned,
       read data interleaved or not
   * - Fabric (``+fabric_latency``, ``+fabric_jitter``, ``+credit_bp``,
       ``+credit_delay``, ``+out_depth``, ``+agent_stall``)
     - Latency of 1 to 20 cycles with up to 80 of jitter, up to 90 % of the
       outbound credits returned late, credits from the first cycle after
       reset, 2 to 8 outbound credits per channel, and agents that refuse a
       channel in up to 60 % of cycles

With every agent at 8 open requests, reads of up to 600 cycles, or memory
refusing 70 % of cycles or more, ``+request_bound`` was set to 60,000 and
``PROGRESS_TIMEOUT`` to 40,000 cycles, because a request held in the retry
list can wait through several rounds of all 64 trackers. The other runs kept
20,000 for both.

.. list-table::
   :header-rows: 1
   :widths: 46 18 36

   * - Test and build
     - Seeds
     - Result
   * - ``random`` in ``min64``
     - 78
     - 78 passed
   * - ``random`` in ``def64``, mirroring off
     - 72
     - 70 passed, 1 failed, 1 unfinished
   * - ``random`` in the minimal build at 8 sets
     - 26
     - 26 passed
   * - ``hot_full_load`` in ``min64``
     - 16
     - 15 passed, 1 failed
   * - ``hot_full_load`` in ``def64``, mirroring off
     - 12
     - 12 passed
   * - ``hot_full_load`` in the minimal build at 8 sets
     - 4
     - 2 passed, 2 failed

Of the 208 runs, 203 passed after 1,154 to 50,993 cycles (median
6,333). None failed on a value, an assertion or a message check. Three
``hot_full_load`` runs with half of the requests on hot lines failed only
because they never had 56 trackers open (41 to 50 at most), which the test
requires for ``retry.trackers_all_busy``. The parked hot requests kept the
load off the trackers, so the stimulus missed its point, and later seeds drew
at most 30 % for the hot share. One run in ``def64`` on a single line, with
all 32 agents at 30 operations each, was stopped unfinished after 10 minutes
of wall clock, so it gives no verdict. Later seeds on 1 to 3 lines ran fewer
agents and fewer operations. One run failed its request bound and is kept as
a test.

.. list-table::
   :header-rows: 1
   :widths: 22 54 24

   * - Test
     - Stimulus and check
     - Cover points required
   * - ``stress_def_retry_grant_wait``
     - Random traffic of ``def64`` with mirroring off. 32 agents keep 8
       requests open on 16 lines, 40 % of them RdIO, WrIO and AMOs and 30 %
       evictions, with reads of 80 to 480 cycles, a fabric of 2 cycles and
       30 % of the credits returned late. A WrIO is held 6,252 cycles without
       a message, answered Retry, and gets its RetryGrant 13,587 cycles
       later, so it completes after 20,937 cycles, past the bound of 20,000.
       "Scilla-HN interface" ("Retry") sends a RetryGrant only while a park
       entry is spare and bounds that wait nowhere. No request is answered
       Retry twice. It passes with reads at a fixed 80 cycles or with no IO
       share. Listed in ``dv/known_issues.txt``.
       ``stress_def_retry_grant_wait_long`` runs it with the bound at 60,000.
     - none

Cover points
============

The harness counts named cover points and prints them with ``+cov=1`` or when a
test fails. A directed test fails when one of its required points was not hit.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Point
     - Counted when
   * - ``req.<message>.home_<U|S|E>``
     - A request enters a slice while the agents' copies give the line that
       home state
   * - ``park.same_line_arrival``
     - A request enters a slice while an earlier request of its line has no
       final answer yet
   * - ``port.retry_out``, ``port.retry``, ``port.retry_grant``, ``req.resend``
     - Retry sent, Retry and RetryGrant received, resend entering the slice
   * - ``snoop.<inv|dgd|fwd>.<state>``
     - A snoop reaches an agent holding the line in that state
   * - ``snoop.back_invalidate``, ``port.back_invalidate_xid``
     - A snoop with an eviction id (64 to 71) reaches an agent, or leaves a
       slice
   * - ``snoop.victim_sent_answer``
     - An agent answers a snoop with victim-sent
   * - ``agent.victim_clean``, ``agent.victim_dirty``, ``agent.clean_evict``
     - Evictions by kind
   * - ``poison.memory_beat``, ``poison.memory_write``, ``poison.forwarded_to_agent``, ``port.dat_out_poison``
     - Poison read from memory, written to memory, delivered to an agent, sent
       on DAT out
   * - ``irq.bit<n>``, ``errlog.code<n>``, ``errlog.overflow``
     - Interrupt causes seen and error log entries read
   * - ``mirror.rec.<record>``, ``mirror.mirror_ack``
     - A record of that kind (``inv``, ``grant``, ``owner_snoop``, ``fill``,
       ``fetch``, ``home_write``, ``stop``, ``handover``) or a MirrorAck leaves a
       slice
   * - ``mirror.fill_data``, ``mirror.recovery_data``, ``mirror.home_data``,
       ``mirror.fill_fail``, ``agent.fill_data``
     - The last beat of FillData, RecoveryData or HomeData, or a FillFail,
       leaves a slice, or an agent installs FillData
   * - ``fill_abort.sent_served``, ``fill_abort.wait_home_read``,
       ``fill_abort.fill_fail_home_read``, ``fill_abort.unsent_home_read``
     - A read whose Fill record had left by an abort is answered by FillData,
       by the home's DataAck at the end of the wait, or by the home's DataAck
       after a FillFail, and a read open at an abort without a sent record is
       answered by DataAck
   * - ``fill_abort.fill_fail_after_abort``, ``fill_abort.late_mirror_ack``
     - A FillFail for a Fill sent before an abort, or a MirrorAck, reaches the
       home after an abort
   * - ``snoop.<inv_fwd|dgd_fwd>.<state>``, ``agent.fwd_data.<state>``
     - A forward reaches the owner in that state, FwdData is received in that
       grant state
   * - ``amo.from_<holding>``, ``poison.amo_response``
     - A directed AMO completed with that holding of the line, an AMO_RESP
       arrived with ``RSP_POISON``
   * - ``failover.retry_to_new_request``, ``failover.retry_to_earlier_request``
     - The failing home's first answer to a request in its drain is Retry, for
       a request that arrived after the start or one that arrived before it
   * - ``failover.retry_grant_after_handover``, ``failover.done``
     - A RetryGrant leaves the old home after the handover, and a failover
       ended with both slices' status and interrupts checked
   * - ``failover.handover_refused``, ``failover.both_done``,
       ``failover.both_refused_by_answer``, ``failover.both_refused_by_yield``
     - A HandoverRefused leaves a slice, a failover at both slices ended with
       both slices' status, interrupts and log checked, and the higher id's
       start ended by the partner's answer or by yielding
   * - ``agent.redirect``, ``agent.redirect_after_retry``
     - An agent sends a request again to the new home after ``WRONG_HOME``,
       for a new request or for a resend after Retry
   * - ``soak.late_mirror_ack``, ``soak.turned_on_again``
     - A MirrorAck enters a home after its abort, and mirroring is turned on
       again after a resync in a soak test
   * - ``retry.trackers_all_busy``, ``retry.resend_while_trackers_busy``
     - ``STATUS.OPEN_TRACKERS`` read within 8 of 64, and the same at one of
       the resends after the hot lines of ``retry_mix`` are released. From a
       tracker's completion to the allocation of the header replayed on it,
       the reservation, the list read and S0 to S4 take up to 8 cycles, so a
       reading within 8 of all counts as every tracker busy.
   * - ``errlog.entry``
     - An error log entry is popped and read over APB
   * - ``port.err_resp_expected``
     - An agent receives an ERR_RESP that the test expected, with the code
       and, for ``WRONG_HOME``, the node it must name
   * - ``upgrade.ack``, ``upgrade.served_as_rdown``
     - An Upgrade is answered with UpgradeAck, or with a data grant because
       the agent lost its Shared copy first
   * - ``reset.mid_traffic``, ``reset.apb_first_cycle``
     - A slice reset starts with requests open, and the APB read of ``ID`` in
       the first cycle after reset completes after one wait state
   * - ``mirror.stop_sent``, ``mirror.late_answer``
     - A Stop record leaves a home, and a MirrorAck or FillFail enters a home
       after its abort and is logged as ``RSP_UNEXPECTED``

Coverage
========

``make coverage`` builds the harness with Verilator's line coverage for each
shipped build, ``def64`` for the default build and ``min64`` for the minimal
one, runs every top-level test of that build with ``+cov=1`` and merges the
data of the runs. It compiles and runs with ``JOBS`` jobs, as ``make test``
does, and ``COV_JOBS`` overrides that. Only the RTL of ``rtl/hn``, ``rtl/lib``
and the functions included from ``rtl/include`` is counted. Verilator counts a
line when a block that holds it runs, and a branch for each arm of an ``if`` or
``?:``. Case arms are counted as lines. The merged data goes to lcov, whose
line and branch figures must each reach 90% for both builds.

The target fails when a build is under either figure, when a test of the build
ends without its own verdict or without its data file, when a test fails that
is not listed in ``dv/known_issues.txt`` or whose failure line lacks the text
of its row there (a listed test that fails with that text still counts), or
when a cover point named in a "Cover points required" column of this plan was
not hit in any run of either build. The throughput tests run in ``min256`` and
``def256`` only and are not part of the figures. The unit tests are not counted
either.

Excluded lines are listed in ``dv/coverage_waivers.txt`` with the reason for
each. An entry names its build (``all``, ``min`` or ``def``) and its block by
the text of the first and last line, so that it follows its lines when the RTL
changes. A waiver whose text is not found, or not found once, fails the target.
The list holds the testbench and checkers, constant functions that only size a
localparam, the default arms of two state machines whose spare codes are never
loaded, and in one build the logic whose inputs the other build's options tie
off at the instance (mirroring and atomics in the minimal build, for example
the recall walk and the tracker's abort arms, and the ``DISABLED`` answer in the
default build). Logic that a test could reach is not excluded.

Each run leaves ``build/coverage/<build>/annotated`` with the count of every
point beside its source line (``%000000`` marks a line never run), and the
lcov data in ``coverage.info``.

The figures below are lcov's. Verilator's own summary, printed beside them,
counts coverage points rather than source lines and gives a little less (91.6%
of the minimal build's branch points, for example). On the build machine, shared
with other work, the whole target took 19 minutes with ``COV_JOBS=2``, 12 of
them compiling the two harnesses.

.. list-table::
   :header-rows: 1
   :widths: 16 18 18 48

   * - Build
     - Lines
     - Branches
     - Measured by
   * - ``def64``
     - 98.9% (3,373 of 3,412)
     - 97.9% (2,188 of 2,236)
     - ``make coverage``
   * - ``min64``
     - 95.5% (2,388 of 2,500)
     - 92.6% (1,578 of 1,704)
     - ``make coverage``

Second-review cases
===================

Each case from the second review of the plan has a rule in "Scilla-HN interface"
and a test. The mirroring cases wait for their feature and are listed here so
that they are written with it.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - What it checks
     - State
   * - ``tainted_rdshared``, ``tainted_rdshared_mirrored``
     - After a double-bit error on an Exclusive entry, a RdShared miss in the
       tainted set invalidates every holder, the old owner ends Invalid, a
       later RdOwn invalidates the reader, and every load sees the last store
     - runs in ``min64``, and in ``def64`` with mirroring on
   * - ``tainted_wrio``, ``tainted_wrio_mirrored``
     - After a double-bit error on a Modified entry, a partial WrIO that
       misses in the tainted set sends Inv to all 32 agents, the old owner
       ends Invalid, and later loads see its bytes merged with the IO bytes
     - runs in ``min64``, and in ``def64`` with mirroring on
   * - ``tainted_amo``, ``tainted_amo_unmirrored``
     - The same with an AMO: every agent is snooped, the AMO works on the old
       owner's dirty word, and memory holds the result
     - runs in ``def64``
   * - ``tainted_rdio``, ``tainted_rdio_mirrored``, ``tainted_rdio_unmirrored``
     - After a double-bit error on a Modified entry, a RdIO that misses in the
       tainted set sends Inv to all 32 agents and returns the old owner's
       dirty data. Memory holds that data afterwards, and so does the mirror
       copy when mirroring is on.
     - runs in ``min64``, and in ``def64`` with mirroring on and off
   * - ``io_from_owner``
     - RdIO and WrIO from the agent that holds the line Modified snoop that
       agent, complete, and merge its data
     - runs
   * - ``dct_dirty_forward_writeback``
     - With direct transfer, an InvFwd of a dirty line that is not mirrored
       forwards it in M, the requester evicts it before writing, and the next
       reader sees the old owner's data
     - written, runs in ``def64``
   * - ``mirror_evict_owned_way_reuse``
     - An SF eviction of an owned mirrored line queues its OwnerSnoop ahead of
       the record of the line that takes the way, and the stream keeps moving
     - written, see `Mirroring tests`_
   * - ``mirror_poison_rdown_recovery``
     - A RdOwn of a mirrored line whose home copy is poisoned gets the
       mirror's data, and the Grant record follows the Fetch. The 150-cycle
       bound is measured by ``mirror_poison_time``.
     - written, see `Mirroring tests`_
   * - ``dbuf_poison_recovery_burst``
     - 64 poisoned reads of mirrored lines at once, with victims arriving,
       all recover without DAT in stalling
     - written, see `Mirroring tests`_
   * - ``amo_from_owner``
     - An AMO from the owner of the line snoops the owner and completes,
       also when the owner's VictimWB crosses the invalidation
     - written, runs in ``def64``

Unit tests for review rows
==========================

Some review rows need a state that the top-level traffic does not reach. The
mirror receiver's unit testbench (``dv/unit/sch_min``) plays the partner home,
the agents and the memory, and drives that state directly.

Most of the ordering engine's tests hold the stream behind a gate. The
testbench grants a spare line to agent 31 and then sends an OwnerSnoop of it,
but keeps agent 31's DgdWB back, so that record waits at the head of the
stream while the records behind it fill the stream queue (up to 31). When the
copy is let go the records run through the engine back to back, one a cycle if
the engine keeps up. A port monitor also checks that no mirror read of a line
is issued to the memory master before every data write of that line that the
protocol puts ahead of it has been accepted there, and that no more than
``MIN_READS`` (4) mirror reads are open at once.

The rate tests take the rate from the MirrorAck credits: the records retired
between the first MirrorAck that passes a given count and the first that
passes a later one, over the cycles between the two. The target is one record
a cycle, and 2 cycles are allowed over the whole window for the way MirrorAcks
batch credits at its two ends.

The results below are from the runner of ``make test``, run for this unit
alone (``scripts/run_tests.py --unit sch_min --no-top``), in the simulator and
in Verilator.

.. list-table::
   :header-rows: 1
   :widths: 20 50 10 20

   * - Test
     - Stimulus and check
     - Review row
     - Result
   * - ``sch_min/pool_bound``
     - Fills the data pool to its bound (``MIN_POOL_LINES``, 64). 48
       OwnerSnoop records, as many as the home can have ahead of a copy, are
       held at the home while their owners' DgdWB copies arrive, and memory
       takes no writes while victims of lines granted long ago fill the pool
       to two free lines. One more victim stops between its beats, and the
       next victim's first beat then holds DAT in. With the pool at its bound
       every early copy must be held, DAT in must wait and nothing may be
       logged. The records are then released with memory still stalled, and
       no copy may be dropped, because each one is either early for one of
       these records or a victim to be written. Memory then resumes, and the
       mirror image, two Fills and the error log are checked.
     - 6
     - passes
   * - ``sch_min/stream_rate``
     - 512 records primed behind the gate and then sent at the full window:
       Invs of 16 lines, then their Grants, so that no two consecutive records
       share a set. The rate is measured over 448 records, starting 16 after
       the gate. The owners then evict and the image and some Fills are
       checked.
     - —
     - passes, 448 records in 448 cycles (an engine that took four cycles
       a record measured 1,792)
   * - ``sch_min/inv_grant_pairs``
     - Inv and Grant of one line back to back, 224 pairs on
       rotating sets (rate over 416 records), then 16 pairs on one set that
       fill its ways (rate over 28 records). Every owner's victim must then be
       written on arrival, which needs every entry that the burst wrote to
       name its owner.
     - —
     - passes, 416 records in 416 cycles and 28 in 28
   * - ``sch_min/same_set_back_to_back``
     - Bursts on one line and on one set. A line passes
       through three owners, with the first owner's InvWB and the second's
       crossing VictimWB in before the records. Four lines of one set, the
       last taking the way of the second, whose owner's victim came early.
       Inv, Grant, HomeWrite, Fill, Inv and Grant of one line. The state left
       is checked through later records: a Fill waits for the owner that the
       burst left (rule 3), victims of the owners it named are written with no
       record behind them (rule 1), the Fill reads the HomeData, and the
       image.
     - —
     - passes
   * - ``sch_min/same_source_takes``
     - Eight OwnerSnoops of agent 12 back to back with
       agent 13's between them, all twelve copies held in the pool before the
       first record and agent 12's in another order than the records. Then
       three slow reads hold three of the four read slots and six Fills and
       Fetches arrive back to back. Exactly four reads may be open, and every
       answer must be right.
     - —
     - passes
   * - ``sch_min/wait_sendback``
     - Four records that wait: a HomeWrite without its
       HomeData, an OwnerSnoop whose copy is late, a Fill whose line's owner
       has not sent its victim, and a read with every slot taken, each with
       records of its own line behind it. Victims of lines granted earlier
       arrive meanwhile and must be written while the stream stays at the
       waiting record. The image then shows the writes in record order, and
       the Fill reads the data of its place in the stream.
     - —
     - passes
   * - ``sch_min/victim_in_grant``
     - Inv and Grant of a line behind three other grants,
       with the owner's victim let go 0 to 23 cycles after the gate, so that
       across the sweep it reaches the engine before, during and after its
       Grant. The victim must be written with no record behind it.
     - —
     - passes
   * - ``sch_min/read_behind_write``
     - Memory takes no AW, so the memory master fills up
       and the receiver's writes wait to be accepted. Then a victim and a
       Fetch of its line, a Fill and the victim it takes, and a HomeWrite and
       a Fill. The port monitor checks the read order above, and no answer may
       come while the writes wait.
     - —
     - passes
   * - ``sch_min/reads_pool_short``
     - Memory takes no writes and victims fill the data
       pool to two free lines, then six Fills and Fetches arrive back to back.
       Every answer must be right and the pool must stay within its 64
       lines.
     - —
     - passes
   * - ``sch_min/stale_drop_burst``
     - Agent 20's victim that matches no record ages out in
       the middle of a burst whose OwnerSnoops take agent 20's other copies.
       One ``DAT_UNEXPECTED`` must be logged, and every other copy
       written.
     - —
     - passes
   * - ``sch_min/drain_orphans``
     - A HomeWrite waits for its HomeData, held at the home, with an
       OwnerSnoop of agent 5 behind it. 63 copies of lines that no record
       names fill the pool, and the next one holds DAT in with the HomeData
       behind it. For 2,000 cycles nothing may be dropped and the stream must
       wait. Then Stop arrives and the HomeData is let go: both records must
       retire, the OwnerSnoop's copy must be written and the 63 others logged
       as ``DAT_UNEXPECTED``. Fails on the RTL before the sweep behind Stop
       (3 of 6 records acknowledged at the watchdog).
     - —
     - passes
   * - ``sch_min/drain_orphans_same_set``
     - As ``sch_min/drain_orphans``, but an Inv and a Grant of line b
       follow the HomeWrite, and the 64 drain copies are of other lines in
       line b's set. Once Stop is in and the HomeData is let go, every record
       must retire within 20,000 cycles and 63 or 64 copies be logged as
       ``DAT_UNEXPECTED``. The sweep keeps every copy of the set, so it
       restarts every five cycles and the pool stays full.
     - —
     - fails (1 of 5 records acknowledged, 4,000 sweeps, 63 copies held),
       known issue
   * - ``sch_min/drain_orphans_queue_full``
     - A HomeWrite waiting for its HomeData and 31 Invs fill the stream
       queue, then 64 drain copies of a set that no record names fill the
       pool and hold DAT in. Stop must stay at the home while the queue is
       full, and once the HomeData is let go every record must retire
       within 20,000 cycles. No sweep starts, because Stop never reaches
       the mirror. The stimulus is a home that lets drain copies go before
       Stop has left it, which the home-side fix named in "Scilla-HN
       architecture" ("Ordering engine") would rule out.
     - —
     - fails (1 of 34 records acknowledged, no sweep, 63 copies held),
       known issue
   * - ``sch_min/stop_then_records``
     - The next period's records arrive right behind the
       MirrorAck of Stop, while the walk still clears entries that name agents
       9 and 10. An Inv and a Fill of those lines must not wait for them.
     - —
     - passes
   * - ``sch_min/reset_engine``
     - Eight resets, 2 to 9 cycles after a burst of Grants,
       OwnerSnoops, Fills, Fetches and a HomeWrite has left the gate with
       victims arriving beside it. A late copy is presented in the first cycle
       after reset and must be dropped without an event, the first record must
       be taken in the first cycle after the walk, and a Fill of a line owned
       before the reset must not wait.
     - —
     - passes
   * - ``sch_min/ecc_same_set``
     - A corrected entry met by a burst on its set (the Fill
       behind must still wait for the victim, and 1 to 5 ``SF_CORRECTED``
       events are allowed, one for each job that read the row rather than
       getting it forwarded). A lost entry met by a burst (Fill and Fetch of
       the set fail, the good entry's victim is written, the lost one's ages
       out). Corrected entries in three rows read by three jobs back to back
       (exactly one event for each row).
     - —
     - passes
   * - ``sch_min/owned_check_bits``
     - A single fault in each check bit and in the parity
       bit of the owned bits is corrected with no event and the row is
       written back whole. A check-bit fault in the read that loses an
       invalid way leaves that way not owned, so Handover waits for agent
       8.
     - —
     - passes
   * - ``sch_min/owned_two_faults``
     - Two faults in the owned bits of a row with no lost
       entry are rebuilt with no event. Two faults in the read that loses an
       invalid way leave no lost way owned, so Handover waits for agent
       8.
     - —
     - passes
   * - ``sch_min/owned_double_lost_owner``
     - The first case that "Shadow directory
       errors" leaves uncovered: an owned entry lost in the same read as two
       faults in its row's owned bits. Handover must not retire in 3,000
       cycles, only ``SF_UNCORRECTABLE`` may be logged, and a reset ends
       it.
     - —
     - passes
   * - ``sch_min/random_bursts``
     - 80 bursts of random grants, evictions, downgrades,
       HomeWrites, Fills and Fetches on 24 lines of 8 sets by 10 agents, with
       crossing and poisoned copies, the copies either all in before the
       burst or arriving beside it.
     - —
     - passes (two seeds here, and 70 more seeds were run once)
   * - ``sch_min/sendback_early_victim``
     - A Fetch, two grants and a downgrade of one line,
       with the first owner's crossing victim and the second owner's DgdWB in
       before the Grants that name them, sent back to back, spread out, behind
       the gate, and mixed with a HomeWrite, a Fill and another owner's victim
       as in ``sch_min/random_short``.
     - —
     - passes
   * - ``sch_min/victim_check_same_set``
     - A victim of a line granted long ago, clean or dirty, let go 0 to 23
       cycles after the gate while a Fetch, grants, an OwnerSnoop and a
       HomeWrite of another line of its set pass through the engine, the
       second time round with every read slot taken so that the Fetch waits
       and sends the jobs behind it back. The victim must be taken, and
       written when dirty, with no record of its own.
     - —
     - passes
   * - ``sch_min/random_4``
     - The random test with seed 520 (600 operations).
     - —
     - passes. It failed before the pool stopped offering a victim check
       whose descriptor was taken or dropped in the same cycle: agent 10's
       clean VictimWB then stayed held after every record had retired.
   * - ``sch_min/replay_early_victim``
     - The opening of ``sch_min/random_short`` cut down and replayed cycle by
       cycle: HomeData of one line and agent 5's VictimWB of another, then
       the HomeWrite, and Inv, Grant to agent 5, OwnerSnoop of agent 5, Inv
       and Grant to agent 7 of the second line, one a cycle. The records are
       shifted by -1 to 2 cycles against the copies.
     - —
     - passes. It failed in the simulator's four-state run while a victim
       check compared the HomeData search answer, which an unwritten stream
       slot left unknown, so the OwnerSnoop of agent 5 never retired.
   * - ``sch_min/random_short``
     - The random test with seed 101 cut to its first 7 operations (12
       records): a grant, a HomeWrite with early HomeData, a Fetch, two
       grants of the Fetch's line whose first owner's VictimWB crosses its
       OwnerSnoop, a Fill and a downgrade.
     - —
     - passes, with the fix of ``replay_early_victim``.
   * - ``sch_min/handover_accept``
     - Failover busy clear: Handover waits for agent 7's
       victim, no yield and no refusal, then promotion and a MirrorAck that
       counts it.
     - —
     - passes
   * - ``sch_min/handover_refuse``
     - Failover busy and this slice's id lower. Once agent
       7's victim is in, exactly one HandoverRefused, whose credits bring the
       count to the Handover, no promotion and no yield. Records from the next
       sequence number are then taken and answered.
     - —
     - passes
   * - ``sch_min/handover_yield``
     - Failover busy and this slice's id higher (straps
       swapped). No yield while Handover waits for agent 7's victim, then
       yield held for 500 cycles with no promotion, MirrorAck or refusal.
       When busy drops, promotion and the MirrorAck follow and yield
       clears.
     - —
     - passes

Formal proofs
=============

``make formal`` runs the proofs below with SymbiYosys, three at a time, and
prints one line per proof: the result, the engine, the depth and the time.
Anything but a pass fails the target, including a time-out (240 s a proof), an
undecided induction or a proof that gives no result. Each proof has a directory
under ``dv/formal`` with one proof file and a wrapper. The wrapper instantiates
the unit, assumes of its inputs only what "Scilla-HN interface" and
"Scilla-HN architecture" require of its neighbours, and states the property as
immediate assertions. A unit whose sizes are constants of the parameter header
is proved at the sizes of ``dv/formal/include/sch_params.vh``, which
``scripts/formal.py --header`` generates from the RTL header (4 trackers and 2
eviction entries, 4 park entries, 8 data buffer lines, 4 reads and 4 writes
open, 8-bit addresses, 4-bit timers). ``make formal`` fails when that copy is
stale.

Every property is also written as a concurrent assertion in the unit's bound
checker under ``dv/checkers``, so it is checked in every simulation of the unit
and of the top level. The last column names that assertion.

.. list-table::
   :header-rows: 1
   :widths: 14 12 30 12 12 20

   * - Proof
     - Unit
     - Property
     - Sizes
     - Engine, depth, result
     - Checker assertion
   * - ``dbuf_lines``
     - ``sch_dbuf``
     - Every line is free or held by exactly one client, so none is lost or
       handed out twice. The pipe and ingress are offered only free lines, and
       never the same one. DAT-wait lines are held and number at most
       ``DBUF_DAT_WAIT_MAX``.
     - 8 lines, DAT-wait cap 6
     - abc pdr, unbounded, pass (2 s)
     - ``a_line_conserved``, ``a_avail_line_free``, ``a_ing_avail_line_free``,
       ``a_avail_lines_differ``, ``a_dat_wait_allocated``,
       ``a_dat_wait_cap``
   * - ``dbuf_ar_hold``
     - ``sch_dbuf``
     - The AR hold is set exactly when the DAT-in head has been refused
       ``DBUF_AR_HOLD_WAIT`` cycles in a row. Under the hold the head is taken
       in every cycle without memory data, and a merging head takes the RAM's
       read port ahead of every read.
     - 8 lines, hold after 64 cycles
     - abc pdr, unbounded, pass (4 s)
     - ``a_ar_hold_after_wait``, ``a_hold_takes_head``,
       ``a_hold_merge_reads``
   * - ``mem_queue_order``
     - ``sch_mem_queue``
     - Each class (home, mirror) offers its oldest slot that is not
       blocked by an open write of its line, a slot is in at most one class,
       and the slot taken is the one offered. A push ahead of another in the
       same cycle counts as older.
     - 4 and 8 slots
     - smtbmc, k-induction with k = 2, unbounded, pass (1 s and 5 s)
     - ``a_queue_home_oldest``, ``a_queue_mirror_oldest``,
       ``a_queue_members``, ``a_queue_pop_picked``
   * - ``mem_starve``
     - ``sch_mem_rd``
     - With the AR channel, the data buffer's AR hold and the writes left
       free, a mirror read waits at most ``STARVE_BOUND`` + ``MEM_READS``
       cycles behind home reads and S4 reads, counting only cycles in which AR
       is free and not held, its own line has no open or newly taken write
       and no home read takes its turn ahead of a starved mirror read, for
       every value of the bound. A waiting mirror read sees at most one such
       turn more than starved mirror reads issued ahead of it. A home read
       that is ready after a starved mirror read went ahead of it is issued
       next, and a home read goes ahead of a starved mirror read only on such
       a turn. No read is loaded into AR under the hold.
     - 4 read slots, 4-bit ``STARVE_BOUND``
     - smtbmc bitwuzla, k-induction with k = 6, unbounded, pass (6 s)
     - ``a_mirror_wait_bound`` and ``a_home_turns_earned``, counted the same
       way, ``a_home_next`` and ``a_home_turn`` (read and write side), and
       ``a_ar_held``
   * - ``rr_arb_bound``
     - ``sch_rr_arb``
     - The grant is one of the requests, and a requester that keeps asking is
       granted before N others have been.
     - N = 4 and 8
     - abc pdr, unbounded, pass (1 s and 1 s)
     - ``a_grant_onehot``, ``a_grant_within_n``
   * - ``sf_owner``
     - ``sch_pipe_decide``
     - When the entry that S4 hits keeps the rules, so does the entry it
       writes: an Exclusive entry has exactly one holder, a Shared entry at
       least one, an invalid entry none. Ownership goes to the requester alone
       and every other holder is invalidated, and a Shared grant over an owner
       downgrades the owner.
     - full size, no state
     - smtbmc bitwuzla, one step covers every input, pass (1 s)
     - ``a_entry_rules``, ``a_owner_alone``, ``a_owner_downgraded``
   * - ``park_order``
     - ``sch_pipe_park``
     - A parked header is offered to S0 only once every older header of its
       line has left the list, and each link points to an older header of the
       same line.
     - 4 entries, 2-bit line addresses
     - abc pdr, unbounded, pass (53 s)
     - ``a_arrival_order``, ``a_prev_older``
   * - ``egress_credits``
     - ``sch_egress``
     - SNP, RSP and DAT flits go only against a credit, and no credit counter
       saturates, while the fabric returns no more than its depth.
     - fabric depth 8 and 63
     - abc pdr, unbounded, pass (2 s and 7 s)
     - ``a_snp_valid_has_credit``, ``a_rsp_valid_has_credit``,
       ``a_dat_valid_has_credit``, ``a_no_credit_overflow``

The times are from one ``make formal`` run inside ``.ci/run`` on the build
machine, 61 s for all eleven proofs, three at a time.

Several things are not proved. The park proof takes the pipe's linking of a new
header behind the tail of its line as given, and ``sch_pipe_dispatch``, which
does that linking, is not proved. The starvation proof bounds the wait over the cycles in
which AR is free and not held and the read's own line has no open write, so a
memory that holds AR or a write's B for long, or a long AR hold, delays the
read by that long. No proof covers one entry per line across the
ways of a set, so "a line never has two owners" rests on simulation. The
trackers, the mirror sender's window, the mirror pool and the ingress retry
list have no proof either. Data values (buffer contents, flit fields) are left to
simulation. The data buffer proof runs at 8 lines because at 64 lines abc pdr
gave no result within 240 s and k-induction took several minutes.

Open points
===========

These readings of "Scilla-HN interface" are the harness's own and are listed so
that the specification can settle them.

* An agent keeps its victim-sent mark for a line until it answers a snoop of
  the line or is granted the line again. The interface does not say how long
  the mark lives, and a broadcast snoop of a tainted set can reach an agent
  whose victim was taken long before.
* ``MEM_POISON`` is expected once per poisoned read and at most once per
  poisoned beat. The interface says each case is logged but not whether per
  beat or per line. ``POISON_FORWARDED`` is bounded the same way.
* The fabric returns its first outbound credits 4 cycles after reset release
  by default. Whether a credit in the first cycles, while the slice's reset
  synchronizer still runs, must be counted is not stated. The ``first_cycle``
  test returns them in the first cycle.
* The SF set of a line is taken to be the low ``log2(SF_SETS)`` bits of the line
  address (the tag is all bits above the set index). Only ``sf_evict_open``
  relies on it.
* ``MIRROR_FILL_FAIL`` is expected once at the mirror for a poisoned Fill and at
  most once at the home. The error code table says "received or sent", while
  the mirror fill section names only the mirror as logging it.
* An agent keeps the mirrored mark of a line while it holds the line, also
  after a downgrade to Shared. The agent rule ends the copying with the first
  writeback that ends the agent's ownership, but an UpgradeAck carries no
  mirrored bit, and the home records an upgrade of a mirrored line, so the new
  owner must copy its writebacks again.
* A miss in a tainted set counts as a line Shared by other agents and sends Inv
  and Grant records, while the mirror's shadow entry still names the owner
  whose SF entry was lost. Ordering rule 3 then holds the Inv record for that
  owner's VictimWB, but the owner answers the broadcast Inv with an InvWB, so
  no record ever takes its copy. ``mirror_tainted_owner`` expects the RdOwn to
  complete and allows one ``DAT_UNEXPECTED`` at the mirror for that copy.
* Three writebacks of one line can not all wait at the mirror at once, because
  the line stays Busy until every record of its transaction is retired. The
  worked timeline therefore makes each owner's writeback wait in its own source
  queue in turn, ahead of its record or behind it.
* The request bound is counted from a request's first send, across every
  Retry and resend, because the requirement bounds the request and not the
  tracker. The retry list serves agents in turn, but a resend that finds the
  park list full again goes back to Retry, so the interface gives no bound on
  how often one request can be retried while others win its line.
* The interface does not say what a mirror does with a writeback copy that
  reaches it after its own reset and before its first record. The reset tests
  allow one ``DAT_UNEXPECTED`` per copy beat at the reset slice and fail on a
  hang.
* The interface gives no error code for a VictimWB copy at the mirror that no
  Grant record will ever name, and the mirror can not tell it from an early
  victim whose Grant record is still on its way. ``mirror_errors`` allows one
  ``DAT_UNEXPECTED`` per beat and requires that the copy is never written.
* Whether a grant decided before a drain, and sent while the drain runs,
  carries the mirrored bit is left open. The harness checks mirrored bits only
  outside a drain.
* A writeback copy from an owner that the home snooped after a drain began has
  no OwnerSnoop record. The interface does not say whether the mirror logs it
  when Stop ends its wait. The drain tests allow one ``DAT_UNEXPECTED`` per
  beat of a copy that reaches the mirror between the drain start and the
  retirement of Stop, and none for a copy after it. A copy that arrives while
  Stop still waits for earlier records is held like any other and is logged
  when Stop retires. The harness takes Stop as retired when the mirror sends
  the MirrorAck that leaves no record of the stream unretired. A
  ``failover_both_skew`` seed found this case: the promoted slice sent InvFwd
  to an owner of a line granted before the handover and then Stop, and the
  owner's InvWB copy reached the mirror three cycles after Stop and seven
  cycles before its MirrorAck.
* A read's tracker is seen only as the AR of its line in ``retry_wait_bound``.
  The memory master may hold reads of trackers already given, so up to 63
  reads can show out of order, and the bound allows for them.
* An AMO has no size field and always works on 8 aligned bytes, so the refused
  cases are alignment, the operation code and a non-zero ``REQ_OPB``.
* Poison in FwdData comes from the owner's copy, whose grant was logged
  already, so no new ``POISON_FORWARDED`` event is expected for it. The
  interface does not say whether the home logs a grant of owner data that
  arrived poisoned.
* The failover section lists what the old home does on the MirrorAck of
  Handover and names ``IRQ.FAILOVER_DONE`` only, while ``IRQ.MIRROR_OFF_DONE``
  is "turning mirroring off ended". The failover tests print whether the old
  home raised ``MIRROR_OFF_DONE`` at the handover and do not check it.
* A reset clears ``HANDED_OVER`` and ``PROMOTED`` and leaves a slice home for
  its own range only. The interface does not say who is home for the old
  range when only the old home is reset after a handover. No test does that,
  and the harness takes the range back to the reset slice.
* The interface says the failing home sends no RetryGrant from the start of
  the drain, and also that a resend arriving in the drain is answered Retry,
  which can only happen after a RetryGrant that left before the start or
  with it. The tests allow a RetryGrant up to 64 cycles after the
  ``CTRL.FAILOVER_START`` write completes.
* An abort ends the drain "as above", and the interface does not say whether
  a Stop not yet sent is dropped with the other unsent records. If it is, a
  partner that still answers never retires a Stop and does not expect
  ``SNP_SEQ`` 0 when mirroring is turned on again. The soak tests therefore
  abort either after Stop has left or just before the partner is reset.
* The interface gives the retry rules as counts (one Retry, at most 31
  parked requests ahead, at most 31 claims ahead) and no cycle bound for a
  request. The soak tests derive theirs from those counts and the harness
  settings, as given under `Soak tests`_.
* The old home's mirror copies of the promoted slice's own range are taken as
  current, once its drain has retired Stop, for every line not Exclusive when
  the Handover reached the partner and not changed since, because the old
  home keeps its mirror role until then.
* The interface does not say in which cycle a ``CTRL.MIRROR_ABORT`` write
  takes effect. The fill tests take a Fill record that leaves up to 4 cycles
  after the APB write completes as one that had left before the abort, and
  then require the home to wait for it.
* After an abort the mirror keeps what it holds until it is reset, because no
  Stop retires and no later record comes. ``random_mirror_abort_fills``
  allows one ``DAT_UNEXPECTED`` per beat of a writeback copy or HomeData that
  reaches the partner between an abort and its reset.
* A failover start in the same ``CTRL`` write that clears ``MIRROR_ON`` is
  taken by the tests as a start while mirroring drains, because the write
  starts the drain. The tests write ``FAILOVER_START`` with ``MIRROR_ON`` as
  it reads, except in the refused cases.
* The log entry of a dropped InvAck, DgdAck or CompAck carries its XID when
  the XID names no tracker or eviction entry waiting for it, and the opcode
  otherwise. When the named tracker does wait for that message, but from
  another agent or only once, the rule can be read either way. The
  ``answer_*`` tests accept either ID there and check it exactly in
  ``answer_owner_wb_wrong_src``, ``answer_io_data_wrong_src`` and
  ``ack_idle_evict``.
