=========================
Scilla-HN architecture
=========================

A slice runs in one clock domain at 400 MHz (2.5 ns) with one active-low
asynchronous reset. It is the home of its hashed sixteenth of memory and, when
built with mirroring, the mirror of its partner's sixteenth. The two roles share
the four fabric channels, the AXI4 master and the APB registers. This document
explains how the slice is built. What is seen at its ports and registers is
specified in "Scilla-HN interface", and this document does not repeat the
message formats.

Block diagram
=============

::

                 +-------------+     +------------------+     +---------+
   REQ in ------>|             |---->| sch_pipe S0..S4  |---->| sch_trk |
   RSP in ------>| sch_ingress |     +--+------+-----+--+     +----+----+
   DAT in ------>|  checks,    |        |      |     |             |
   SNP in --+    |  retry list |     sch_sf  sch_snp sch_mout      |
            |    +------+------+   (+evict)    |     |             |
            |           |                      |     |             |
            |           v                      v     v             v
            |      +----------+          +-------------+     +-----------+
            |      | sch_dbuf |<-------->|  sch_egress |---->| SNP out   |
            |      | 64 lines |          +-------------+     | RSP out   |
            |      +----+-----+                ^             | DAT out   |
            |           |                      |             +-----------+
            |      +----+-----+   +---------+  |
            +----->| sch_min  |-->| sch_mem |<-+------> AXI4 master
                   | (mirror) |   +---------+
                   +----------+
                                  sch_amo (on sch_dbuf lines)
                                  sch_ras <----> APB, irq

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Unit
     - Job
   * - ``sch_ingress``
     - Registers the four input channels, checks every flit, returns credits,
       and holds requests that find no tracker in the retry list
   * - ``sch_pipe``
     - Five-stage request pipeline: SF and CAM lookups, park list, victim
       choice and the S4 decision and dispatch
   * - ``sch_sf``
     - Snoop filter (16 ways, banked, SECDED, pseudo-LRU) and the 8-entry
       eviction buffer
   * - ``sch_trk``
     - 64 trackers with snoop-answer tracking, owner-writeback capture and
       progress timers
   * - ``sch_snp``
     - Builds multicast snoops and routes acks and owner data back by id
   * - ``sch_dbuf``
     - 64-line data buffer with byte masks and per-beat poison
   * - ``sch_mem``
     - AXI4 master, 32 reads and 16 writes open, home ahead of mirror
   * - ``sch_amo``
     - The ten 64-bit operations, two pipelined stages
   * - ``sch_mout``
     - Home side of mirroring: the record stream, its sequence numbers and
       window, early grant
   * - ``sch_min``
     - Mirror role: stream queue, per-source queues, ordering engine, shadow
       directory, fills, fetches and promotion
   * - ``sch_egress``
     - The three output channel senders with their credit counters
   * - ``sch_ras``
     - Error log and counters, interrupts, failover control and the APB
       registers

Home transaction flow
=====================

Ingress and the retry list
--------------------------

``sch_ingress`` registers each channel in a port register, checks opcodes,
fields, the address hash and transaction ids, and returns a credit for every
buffer it frees. A bad message is logged through ``sch_ras`` and dropped, and a
bad request also gets an error response so the agent does not wait forever.

REQ in never backs up behind the trackers. A header that needs a tracker and
finds none is written into the retry list instead of being answered, so a busy
slice costs the agents no message and the REQ link carries each request once.
CleanEvicts and victims need no tracker and are never held.

Ingress decides where each request goes before S0, from the tracker credit
count that the pipe reports. A header goes to S0 when it needs no tracker, when
it is a resend on a reservation that is live for its agent and transaction, or
when a credit is free and the list is empty. Any other header is written into
its agent's slots with no S0 cycle. The list keeps the whole header, 8 slots per
agent and 256 in all, in a RAM behind the wrapper. Each agent's slots are a ring
with its own head and count, and since an agent has at most 8 requests open,
the ring can not overflow. A new request never takes a tracker while the list
holds anything, so no request waits behind younger ones.

The list is served by tracker reservations. A round-robin pick over the agents
reads the head of the next agent's ring into a stage register, and the stage is
offered to the tracker pool. When a tracker is reserved for it, a held header
moves into a two-entry replay queue with ``REQ_RESEND`` set and ``REQ_RSV_TRK``
naming the tracker, and it enters S0 on that reservation ahead of new headers.
The pick, the reservation and the replay are each a cycle, and the second queue
entry lets the list reserve in a cycle in which S0 does not take the first, so
the list can serve one header a cycle. For example, agent 3 holds two reads and agent 7 one. As
trackers free, the list replays agent 3's older read, then agent 7's, then agent
3's second.

Woken parked headers come first. A tracker that completes with a non-empty park
list is kept for the head it wakes, and a head woken by an eviction entry takes
the next free tracker. The pipe therefore opens a reservation only while a
tracker is left over for a woken head, and offers ingress a credit on the same
terms, so only trackers freed with nothing waiting for their line feed the list.

Retry and RetryGrant remain for refusals in S4: a full park list, a set with
every way pinned, a full eviction buffer, no data buffer line, or no room in
the record queue. A miss that
finds every memory read slot taken is not refused. It allocates, and its
tracker issues the read through the read arbiter once a slot frees. A refused header, held or new, is answered
Retry and its transaction joins the head of its agent's ring, marked as refused.
Outside a failover drain, such a refusal is the only push to the front of a
ring, so the pick and the stage check the refusal alone. The REQ head, which
may be pushed to the back of a ring in the same cycle, does not reach the
list's RAM read address.
When its turn comes the reservation sends RetryGrant instead of a replay, and
the agent resends. The reservation belongs to that agent and transaction. It is
released when the header on it leaves S4 without allocating, or when the resend
has not reached S1 within ``RSV_TIMEOUT`` cycles of the RetryGrant, which is
logged. The timer starts in the cycle the RetryGrant leaves on RSP, which egress
reports to the tracker. Before that the RetryGrant may wait behind Retry answers
for RSP credit for longer than ``RSV_TIMEOUT``, and the agent can only count
from the RetryGrant it receives. A header
claims its reservation as it enters S1, and a claimed reservation can no longer
time out, so a late resend can not share its tracker with a new request. A
replay's reservation is claimed from the start.

A RetryGrant's reservation also holds a park entry. Without that, a resend for
a hot line could keep finding the park list full and be retried over and over,
because nothing ordered the competition for an entry that had just been freed.
The tracker pool counts the reservations that hold an entry, and a RetryGrant
is sent only while a park entry is spare, while any other header parks only
while two are spare. A resend on its reservation parks whenever its line is
Busy. The count is taken from registers a cycle late, so a grant is added back
for the following cycle. It can run high for a cycle after a release or a
time-out, which only delays a grant or a park by that cycle.

A header that already holds a park entry (a resend on its reservation, or a
woken head) is never answered Retry for a missing resource. It waits in its
entry instead, with a mark and the resources it was short of (data buffer line,
a line under the DAT-in cap, eviction entry, free way, record room). One waiting
entry at a time holds the claim. The park list hands the claim round-robin over
the waiting entries, so an entry gets it after at most 31 others, and offers the
claim holder to S0 only when the resources it lacked are free. While the claim
is held, S4 treats those resources as taken for every other header (a free way
only for misses in the claim's set), so whatever frees is kept for the claim
holder. It normally allocates in its next pass through the pipeline. Another
pass is needed only when a resource it was not short of ran out meanwhile,
which is added to its marks, or when a victim took the last data buffer line,
since victims are not held back. A new request for the line of a waiting entry
finds the entry in the S1 search and parks behind it, so it can not overtake
on the line either.

Record room counts as free for the claim whenever ``mout_pipe_mirrored`` is
low, since S4 then makes no record. We need this for the mirroring drain. A
claim for room taken just before ``CTRL.MIRROR_ON`` is cleared would otherwise
last until the partner answers, because a tracker record that waits on a full
window keeps ``mout_pipe_room`` low through the drain. The list would be held
with it, and the slice would serve no new request although its decisions no
longer need room. With the MirrorAcks held in ``top/failover_refused`` (seed
2607) that stopped every grant of the slice for about 500 cycles.

Without the claim a resend could lose this race on every visit. In a soak
with slow mirror-region writes, requests of other agents took each data buffer
line or record slot as it freed during the Retry round trip, and one RdOwn was
retried for more than 20,000 cycles. For the same reason the list is held:
while a claim is held, or the data buffer or record queue is full, the pipe
opens no reservation for the list. A replay in that state could only be
refused, and a refused replay leaves the fair order of the list for the Retry
round trip. Held requests keep their place and go once the resources are back.

A replay holds no park entry, and S4 looks up the reserved tracker to tell the
two apart. If replays held entries too, a park list filled by two hot lines
would stop every replay, and with new headers held behind the list, the whole
slice would wait for those lines. For the same reason the list passes over an
agent whose head is a refused request while no park entry is spare, and serves
the other agents. The refused requests of an agent always come first in its
ring, because a refusal goes to the head and a held header to the tail, so the
list keeps a count of refused entries per agent and the pick knows the kind of
every head without reading the RAM.

During a failover drain (see `Failover`_) the stage works differently. The pick
reads the oldest held header of an agent, which sits right behind its refused
entries, and the stage answers it Retry and adds one to the agent's refused
count. Nothing is offered to the tracker pool, so no replay and no RetryGrant
leaves the list. An entry staged before the drain started, or during a drain
that has ended, is dropped and read again. Answers that ingress makes itself
share the Retry queue with the refusals from S4, and they are queued only while
the queue is below the limit at which new headers stop entering S0, so the
pipe's refusals always find room.

A header held in the list passes the range check again before it is replayed.
The slot keeps one bit saying whether the line hashes to the partner, and when
the stage finds a held header whose line is no longer homed here (the own range
after the handover), it answers ERR_RESP ``WRONG_HOME`` naming the partner,
logs ``REQ_WRONG_SLICE`` and drops the entry without a reservation. The answer
closes the request, which was counted open when it was held. Normally the drain
has turned every held header into a refused one long before the handover, so
this is a safety net for the rest.

Pipeline
--------

``sch_pipe`` takes one header per cycle through five stages.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - Choose a source: victims handed back by trackers and woken parked
       headers first, then replays and resends on a reservation, then victims
       from ingress, then new headers, and last the recall ops of the
       failover walk
   * - S1
     - Read the SF bank of the set. Search the tracker CAM, the eviction
       buffer, the park list and the headers in S2 to S4 for the same line.
   * - S2
     - SF row returns, SECDED check and correction
   * - S3
     - Hit and way, state decode, victim choice among the unpinned ways
   * - S4
     - Decide: allocate a tracker, park, retry or answer. Write the SF.
       Dispatch to ``sch_trk``, ``sch_snp``, ``sch_mem`` and ``sch_mout``.

``sch_pipe`` itself only connects the modules that hold the stages.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``sch_pipe_pick``
     - S0: the source pick, tracker credits and reservation claims, and the
       S1 register
   * - ``sch_pipe_look``
     - S1 to S3: the SF lookup, the tracker, eviction and park CAMs, the
       same-set wait, way pins, the forwarding into S1 to S3, and the S4
       register
   * - ``sch_pipe_dispatch``
     - S4: the holder of the line, the decision (``sch_pipe_decide``), the
       park list (``sch_pipe_park``), the next eviction entry, the table that
       routes VictimWB to its tracker, the dispatch, and the mirror records
       (``sch_pipe_rec``)
   * - ``sch_pipe_recall``
     - The recall walk of the failover drain (see `Failover`_)

Only S4 writes the SF, and it writes the state that the transaction will leave
behind. A RdOwn writes Exclusive for its requester in S4 while its
invalidations are still out, because the open tracker keeps the line Busy and
every later request for the line parks until the tracker completes. No tracker
writes the SF when it completes.

The pipeline has exactly three stalls and bypasses, and no others.

1. Same line. S1 notes every open tracker, eviction entry, parked header and
   older header in S2 to S4 of the same line. Completions of trackers and
   eviction entries, and the S4 outcome of every older header, are forwarded
   to the headers in S1 to S3. In S4 a header parks behind the youngest holder
   that still exists, in arrival order. A header whose holders have all gone
   is decided as if it had matched nothing.
2. Same set. The S4 result for a set (new row, pseudo-LRU bits and any way it
   pins) is forwarded to headers in S1 to S3 of that set. A header that would
   enter S3 in the cycle an older header of the same set is in S4 waits one
   cycle in S2, so that no two headers choose a way from the same row.
3. Posted writes. Each SF bank has a one-row write buffer. S4 writes into it,
   and it drains in any cycle in which S1 does not read that bank. A lookup
   takes the buffered row when it holds the lookup's set. S1 stalls for one
   cycle only when S4 must write a bank whose buffer is still full.

The pipeline model (see "Scilla-HN protocol models") settled the details that
the three rules leave open, and the RTL follows them.

* The S4 forward also names the victim line and the eviction entry it moves
  to. A header of that line in S1 to S3 takes the new entry as a holder. The
  model found that without this a CleanEvict already past S1 loses its update,
  and a read of the victim line opens a tracker beside the eviction entry.
* A tracker or eviction entry whose completion pulses in the cycle of an S4
  decision counts as gone for that decision. An eviction that ends in that
  cycle takes effect before the decision.
* A woken head keeps its park entry until it leaves S4, so a new header of its
  line parks behind it, and it counts as a holder only for headers younger than
  itself. A woken head that finds a new holder in S4 parks again at the front
  of its list.
* A woken head that is retried in S4 leaves its list, and the next head wakes.
  A woken head that finds no tracker credit at S0 waits for one and lets other
  sources pass, because the trackers it waits for may be reserved for replays
  that need S0.
* S0 takes a tracker credit for every header that may allocate without a
  reservation, woken heads included, and the credit returns when the header
  leaves S4 without allocating.

There is no replay. A tracker or eviction entry that completes wakes the head
of its park list, which returns to S0 with priority. The rest of the list
follows the tracker that the head allocates, or the next head wakes if the
first allocates none. A full park list (32 entries), a set whose 16 ways are all
pinned by open trackers or eviction entries, a full eviction buffer, or a
mirrored decision that needs records while ``sch_mout`` has no room for two
answers Retry.

A CleanEvict never parks. In S4 it clears its sender's bit wherever the line is
tracked, Busy or not. A VictimWB never needs a park entry either: only the
agent that a tracker granted ownership to can send one while the tracker is
open, so every tracker has one parked-victim slot of its own.

A request from the agent that the SF names as owner means that the agent's
VictimWB is in flight. For RdShared, RdOwn and Upgrade the tracker waits for
that victim and serves the request from its data. AMO, RdIO and WrIO from the
owner snoop the owner instead. If the victim did cross, the owner answers
"victim already sent" and the tracker captures the victim, exactly as for any
other snoop. We limit the wait to the three cacheable requests because an
agent may legally issue an IO request or an atomic to a line it still owns, and
a tracker that waited for a victim that is never sent would hang.

Trackers and ids
----------------

``sch_trk`` holds 64 trackers. Each keeps the line, its set and way, the
requester and its transaction id, the agents it snooped that have not answered
yet, the owner-writeback capture,
a data buffer line, CompAck and MirrorAck flags and a progress timer. Tracker
ids 0 to 63 and eviction entry ids 64 to 71 form one 7-bit id space, carried by
snoops and returned by their answers, so ``sch_snp`` routes every answer with a
single decode. When a timer passes ``PROGRESS_TIMEOUT``, the tracker logs its
id, line and state, raises the interrupt, and keeps waiting.

The trackers are ``sch_trk_entry`` instances, and ``sch_trk`` decodes the
events for them by id. The functions they share sit in modules of their own.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``sch_trk_credit``
     - Free tracker count, the next tracker for S4 (lowest free) and for a
       reservation (highest free), and the park entries held by reservations
   * - ``sch_trk_egr``
     - DAT grants and RSP messages to egress, with their round-robin picks
   * - ``sch_trk_mem``
     - Memory reads on port Q and the shared write port, with the reads held
       behind queued victim writes
   * - ``sch_trk_vwr``
     - The victim-write queue
   * - ``sch_trk_amo``
     - Operands and job pick for ``sch_amo``
   * - ``sch_trk_err``
     - Open tracker count and the trackers' error events
   * - ``sch_trk_arb``
     - The round-robin pick over the 64 trackers, one for every port they
       share

Every grant of a cacheable line is answered with CompAck, and the tracker keeps
the line Busy until it arrives. Without it an Inv for a later writer, sent on
SNP, could overtake the earlier grant on DAT, and the agent would install stale
data after acking the invalidation ("Design of a Shared Coherent Cache for a
Multiple Channel Architecture", section 5.4).

A VictimWB of a line that no tracker holds takes no tracker. Its header is
dropped in S4 and its data goes to memory through the victim-write queue, 64
entries in flops (one per data buffer line, so it never fills). The queue
shares the trackers' memory write port with the trackers and the eviction
buffer, and an entry leaves only when ``sch_mem`` takes it. Until then
``sch_mem`` orders no read against it, so the trackers hold the reads of its
line themselves:

* Every entry compares its line with the header in S3, and so does a VictimWB
  queued from S4 in that cycle. The hit is registered into S4, where a request
  that would read memory is allocated as a read-later, exactly as when every
  memory read slot is taken.
* A tracker keeps its memory read back while a victim write of its line is
  queued. It learns of the entry from the S4 hit when it allocates, or when a
  VictimWB of its line is queued while it is open, and then waits until the
  queue head has passed the newest such entry. A read that ``sch_mem`` has
  already refused stays on the port, because a refused request must be held,
  so a victim write of its line queued after the refusal does not stop it.
  A tracker's own writes need no such hold. Each follows a read that waited
  (a WrIO or AMO merges over memory data unless an owner had the line dirty),
  or carries data from an owner that could only have got the line through
  such a read.

The port's three picks (client, tracker write, tracker read) move on as soon
as a pick is latched, whether memory takes it at once or refuses it and it is
held. Moving on only after a pick taken at once would turn them into a fixed
priority whenever memory refuses most cycles, and a tracker could then wait
for the port for tens of thousands of cycles.

For example, with all 16 write slots held by starved mirror writes, a VictimWB
of line L waits in the queue, and a RdShared of L two cycles later is allocated
as a read-later and reads only after ``sch_mem`` takes the victim write. The
victim writes need only the write port, which the held reads never occupy, so
they always drain.

Snoops and victim crossing
--------------------------

``sch_snp`` sends one multicast flit per sharer vector and routes acks and owner
data back to the tracker or eviction entry by id. A VictimWB that arrives while
a tracker of its line waits on that owner is captured as the owner's data,
whichever of the victim and the "victim already sent" ack arrives first.

Answer matching
---------------

An answer is matched by its sender as well as by its id. A tracker loads its
snoop vector as a set of pending agents in the cycle after S4, and an eviction
entry loads its holders at allocation. An InvAck, DgdAck, InvWB or DgdWB is
taken only from an agent whose bit is set, and taking it clears the bit. The
snoops are resolved when the set is empty, so no separate ack count is kept. A
tainted-set miss snoops every agent, and an InvAck and the owner's InvWB can
then arrive in the same cycle and clear both bits. Should one agent send both in
one cycle, the writeback is its answer and the InvAck is refused.

A writeback's beat 0 lands in the entry's line well before its header, which
clears the sender's bit after beat 1. In between, the writeback is already the
agent's answer, so every tracker and eviction entry keeps a second vector,
``wb_owed``, with a bit for each agent whose beat 0 is in the line and whose
header has not arrived. Ingress announces each owner writeback it takes (a
beat 0 written, or a header-only flit) in the next cycle with the sender and
the XID, and the entry named by the XID sets the sender's bit. The header
clears it together with the pending bit, and allocation clears the vector.
While the bit is set the entry refuses the agent's InvAck and DgdAck, and its
DAT lookup finds no line for a beat 0 or a header-only InvWB or DgdWB from
that agent, so a second writeback is dropped and logged as
``DAT_UNEXPECTED``. Beat 1 needs only the pending bit and is still taken.

The bit does not depend on what else the agent sends, which matters when a
dropped beat 1 of another message ends the writeback at ingress. Its own beat
1 is then out of order and dropped, no header comes, and the bit stays set
until the entry is reallocated. A tracker in that state waits until its
progress timer passes ``PROGRESS_TIMEOUT`` and logs ``TRK_TIMEOUT``, and an
eviction keeps its line Busy. Neither grants from nor writes a line that holds
half of a writeback.

The entry's bit is visible two cycles after the take, and ingress covers
those two cycles itself. It flags an ack from the same agent to the same XID
in the cycle of the beat 0 write or header-only take and in the cycle of the
announcement, and the entry refuses a flagged ack. In the cycle after a
header-only take, whose header reaches the entry only then, ingress also
refuses a beat 0 or header-only writeback of the same agent and XID. After a
written beat 0 no such flit can be taken in the next cycle, because beat 1 is
awaited. For the beat rules ingress keeps per source whether beat 1 is
awaited, whether its beat 0 was dropped, and the id and opcode of its beat 0,
and moves them on with every beat that arrives in order, whether it is
written or dropped.

For example, agent 5 owns a dirty line and answers tracker 0's Dgd with DgdWB,
and sends DgdAck a cycle after beat 0. Ingress flags the DgdAck, so it is
logged with node 5 and ID 0 and dropped. Beat 1 comes 40 cycles later and
completes the line, and the tracker writes memory and grants from agent 5's
data. Had agent 5 sent a DgdWB beat 1 with XID 1 right after beat 0, ingress
would have dropped that beat and ended the message, and the own beat 1 would
be dropped as well. A DgdAck four cycles after beat 0 then finds bit 5 of
tracker 0's ``wb_owed`` set and is logged and dropped in the same way, and
tracker 0 sends no grant, writes no memory and logs ``TRK_TIMEOUT``.

The other answers follow the same rule. A CompAck is taken once, from the
requester of a cacheable grant. IoWrData is taken from the requester of a WrIO
while its tracker waits for the data. RecoveryData is taken while the tracker
waits for it, and FillFail while a fill or a fetch is open. Ingress accepts
those two only from the partner.

The data buffer lookup of DAT in carries the sender and the opcode with the id,
so ingress finds a line only for the agent that owes that data. A flit from
anyone else is dropped and logged as ``DAT_UNEXPECTED`` before it writes a byte,
on either beat. An RSP that its tracker or eviction entry does not take, an idle
one included, is dropped and logged by ``sch_trk_err`` as ``RSP_UNEXPECTED``
with the sender's node and the flit's XID. The eviction buffer reports through
the same event, because RSP in delivers one flit a cycle to either a tracker or
an entry, so the two never report in the same cycle.

For example, tracker 5 serves a RdOwn and snoops agents 6 and 7. Agent 9 sends
InvAck with ``RSP_XID`` 5, which is logged with node 9 and dropped. Agent 7
answers twice, and its second InvAck is logged the same way. The OwnAck leaves
only when agent 6 has answered as well.

Direct transfer
---------------

With ``DCT_EN``, a request that finds an owner sends it InvFwd or DgdFwd. The
owner sends the line straight to the requester with the grant state and answers
the home as it would a plain snoop. For a downgrade, or for a mirrored line,
that answer carries the dirty data so that memory and the mirror stay current.
For an invalidation of a line that is not mirrored the answer is header-only,
and the forwarded data of a dirty line therefore carries M in its state field.
The requester installs the line Modified and owns the writeback. An owner whose
victim had already left answers "victim already sent" and forwards nothing, and
the tracker grants from the captured victim. Without ``DCT_EN`` the home
collects the owner's data and grants it itself.

The S4 decision marks the tracker as forwarded and ``sch_snp`` keeps the
requester's node and transaction id beside the snoop, so the forward costs no
extra cycle. The tracker treats the owner's InvWB or DgdWB as the sign that the
line went across. It then sends no grant, writes any dirty data it got to
memory, and completes on the requester's CompAck, which may arrive before the
owner's answer. A "victim already sent" answer, or an owner that no longer
holds the line at all, leaves the tracker on its normal path, and it grants
from the victim or from memory. Egress closes the requester's open request when
the forward leaves, and a home grant from a forwarded tracker closes nothing
more. On a mirrored line the Grant record goes out with the OwnerSnoop in S4,
ahead of the InvFwd, and the tracker owes no record of its own.

IO reads and writes, atomics
----------------------------

An IO read returns the line without changing its state, after downgrading an
owner. An IO write pulls its data, invalidates every copy, merges the owner's
dirty data under the byte mask and writes memory. ``sch_amo`` executes the ten
64-bit operations (add, and, or, xor, swap, compare-swap, signed and unsigned
min and max) in two pipelined stages on the word in the data buffer line, after
the tracker has recalled every copy. The result is written to memory with the
strobes of that word, and the old value returns on RSP.

An AMO is planned in S4 like an IO write. It invalidates every holder, the
requester included, and waits for the owner's data or reads memory.
``sch_trk_amo`` sits between the trackers and ``sch_amo``. It keeps the opcode
and both operands in a 64-entry RAM written at allocation, because 128 bits of
operand flops per tracker would cost more than the rest of the tracker. A
tracker whose line is complete raises a job request, a round-robin pick reads
the operands in the same cycle, and the job waits in one register until
``sch_amo`` takes it. A waiting request is picked in its first cycle, so jobs
for different lines reach ``sch_amo`` back to back and the atomics run at its
own rate. The completion comes back by tracker id with the old word, which the
tracker keeps in its byte mask register (an AMO has no mask). The tracker then
writes the line with the word's strobes, or with all strobes when the line
holds an owner's dirty data or was repaired from the mirror, and sends AMO_RESP
once the write response is in. A poisoned word is answered at once and not
written. AMOs to one line meet in the park list like any other requests and
run one at a time in arrival order. On a mirrored line the tracker queues a
HomeWrite record when the result is final and sends the line as HomeData, as
an IO write does.

.. list-table:: AMO steps of a tracker
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Ends when
   * - Recall
     - every InvAck and the owner's InvWB are in, or the victim is captured
   * - Read
     - the memory read is back (skipped when the owner's data was dirty)
   * - Job
     - ``sch_trk_amo`` has picked the tracker and ``sch_amo`` has taken it
   * - Execute
     - ``sch_amo`` reports the old word, the new one is in the data buffer
   * - Write
     - the memory write response is in (skipped when poisoned)
   * - Answer
     - AMO_RESP has left, and on a mirrored line every record is retired

Snoop filter
============

``sch_sf`` has 16 ways by 2,048 sets (256 in the layout build, fewer in tests).
An entry holds the tag (every line address bit above the set index, 35 bits at
2,048 sets, so the partner's lines fit after failover), the state, a 32-bit
sharer vector and a 2-bit sharer class (one holder, two, three or more), all
under SECDED. The class is written in S4 so that victim choice in S3 is a
priority pick over 16 ways with no popcount.

The array is split into 8 banks by the low set bits. Each bank is a
single-port RAM whose row holds all 16 ways of one set.

ECC and taint
-------------

A single-bit error is corrected in S2 and written back by the S4 write of the
same header (S4 always writes when S3 reported an error). A double-bit error is
logged and raises an interrupt, and the way is marked BROKEN: it is pinned out
of use and its set is tainted. The lost entry could have named any line of the
set, perhaps held Exclusive, so a miss in a tainted set that allocates an entry
sends Inv (never Dgd) to all 32 agents, collects every answer and any owner's
data, and only then grants. The new entry therefore lists every holder that
remains, which is the requester alone. For a RdShared this means we invalidate
all copies and grant Shared to the requester. A Dgd would leave sharers that no
entry lists. A WrIO or AMO miss in a tainted set takes no entry, but it must
still recall a copy that the lost entry may have named, so it sends the same
broadcast Inv and marks its tracker to take dirty data from any agent. A RdIO
miss there does the same. We use Inv and not Dgd for it because a downgraded
owner would keep a Shared copy that no entry lists, and the failover walk
recalls only what the SF lists. The tracker writes any dirty data to memory and
returns it in the IoRdData. On a mirrored slice the trackers of a RdShared and
a RdIO miss then send a HomeWrite with the line they returned. Nothing else
would take the old owner's InvWB copy at the mirror. Without the HomeWrite the
mirror copy would stay stale, the copy would age out, and the shadow entry
would keep naming the old owner, so the next record of the line would wait at
the mirror for a copy that is gone. An ownership grant needs no
HomeWrite, because its Inv record takes the copy. The taint lasts until reset.

Victim choice and the eviction buffer
-------------------------------------

Victim choice skips ways pinned by open trackers or eviction entries (found by
a set-index CAM) and BROKEN ways, and prefers an invalid way, then the lowest
sharer class, then tree pseudo-LRU. The victim moves into the 8-entry eviction
buffer, the way takes the new line in the same S4 write, and the buffer
back-invalidates the victim's holders (writing the owner's data to memory)
while lookups still find the victim there. The entry keeps the holders that
have not answered yet and takes answers as described under answer matching. An entry whose victim is Exclusive
asks for a data buffer line before it snoops. If the owner's VictimWB lands
first, its own line holds the data and the entry's request is dropped, and a
line granted in that same cycle is freed at once. When the victim is an owned line and
mirroring is on, the OwnerSnoop record for it is queued in the same S4 dispatch,
ahead of any record of the line that takes the way. The mirror must see the
owner's snoop before the way changes hands, or rule 3 below would have the new
record wait for a victim that the mirror can not place.

Because agents never drop lines silently, the SF is exact and evictions happen
only on set conflicts. The eviction buffer is not on the throughput path.

Clear walk
----------

After reset a walk writes every set invalid, one per cycle, in the SF and in
the shadow directory. REQ and SNP credits are returned only when the walk ends.

Data buffer
===========

``sch_dbuf`` holds 64 lines as 128 beats of 256 bits in one 1R1W RAM (the
PDK's register-file macro), with a 64-bit byte mask per line and two poison
bits per beat in flops. The macro has no write mask, so a byte merge is a read,
a merge and a write back.

The mask marks the bytes written from DAT in, and memory data only fills the
bytes not yet marked. An owner's writeback merged under WrIO data fills them
as well and then marks the whole beat. One poison bit of a beat belongs to the
filled bytes and is set to the poison of the last fill that wrote a byte. The
other belongs to the marked bytes. A DAT-in write that leaves the whole beat
marked clears the fill bit, so a full-line WrIO over a poisoned memory read or
a poisoned owner writeback is written clean, while a WrIO that leaves one
memory byte in a poisoned beat is written poisoned. A read reports its line
poisoned when any bit of either beat is set.

A write passes two stages. W0 picks a writer and updates the mask, and W1
writes the RAM (merging a partial beat with the beat that W0 read) and the
poison bits. The poison bits are computed in W1 from the mask that W0 looked
up, because the DAT-in mask lookup and the full-beat test do not fit into one
cycle at 400 MHz. A read still sees every write accepted up to its own cycle.
It takes the bits of its line with the W1 update of that cycle, and the W1
update of the next cycle, which belongs to the last write it must see, is
applied to them on the way out to the read port.

Egress sets ``DAT_POISON`` on a beat from the poison bit of its line, whatever
set the bit (a memory beat or an owner's writeback). It reports the bit with
each tracker line it has sent, and the tracker logs ``POISON_FORWARDED`` for a
DataAck, OwnAck or IoRdData that left poisoned, once per grant. A line repaired
from the mirror is a fresh line and leaves clean. An AMO reads the same bit and
logs the event with its poisoned AMO_RESP.

DAT in must never deadlock behind the buffer. At most 56 lines may wait on
DAT-in data (snoop writebacks, pulled IO data and recovery data). The other
eight can always be taken by memory reads and victims, which drain without DAT
in. A victim that parks behind an open tracker holds its line until that
tracker completes, and completion needs only RSP in.

A victim takes its line only once both of its beats are in. An agent may stop
between the two beats of its victim for as long as it likes, and every agent may
do so at once, so a victim that took a line at beat 0 could leave the lines
outside the cap waiting on DAT in as well. Ingress therefore keeps beat 0 of each
agent's victim in a staging RAM of 32 beats, one per agent, with the poison bits
in flops. An agent never interleaves two of its own lines on DAT, so its entry
is always empty when its next beat 0 arrives, and beat 0 never waits at the head
of DAT in. When beat 1 reaches the head, ingress
takes a line and writes beat 1 in that cycle, writes the staged beat in the next
cycle, and the pipe sees the victim in the cycle after that. Reads do not pass
through this path.

The pipe takes the lowest free line and ingress the highest, so ingress is
normally offered a line only when two are free. While beat 1 of a victim waits
at the head for a line, ingress raises ``ing_dbuf_want``, and a single free line
is then offered to ingress and not to the pipe. Without this rule the pipe could
take every line as it frees and hold DAT in for as long as reads keep coming.

The lines are held as follows.

.. list-table::
   :header-rows: 1
   :widths: 50 15 35

   * - Holder
     - Lines
     - Released after
   * - Trackers waiting for a snoop writeback, IO data or recovery data
     - at most 56
     - DAT in
   * - Memory reads, and victims in the pipe or parked behind a tracker
     - the rest
     - memory, RSP in and egress
   * - Ingress, for the victim whose beat 1 is being written
     - at most 1
     - two writes on the buffer's write port

Only the first row waits on DAT in, so at least eight lines drain without it,
and the head of DAT in can always be taken:

* Beat 0 of a victim goes into its agent's staging entry at once.
* Beat 1 of a victim needs a line. The lines outside the cap keep freeing, and
  the first one that frees while the victim waits goes to it.
* Snoop writebacks, IO data and recovery data go into the line that their
  tracker already holds and need only the write port.
* Copies for the mirror go to the mirror role, whose data pool never blocks DAT
  in for good.
* Anything else is dropped and logged.

For example, 56 poisoned reads wait for their recovery data while ten agents
have each sent beat 0 of a dirty victim and stopped. The ten beats sit in
staging and hold no line, so the recovery data behind them is taken as it
arrives. How long a beat 1 then waits for its line depends on how long reads
hold the other lines, which is set by memory latency.

The head of DAT in also needs a cycle on the write port, and memory data takes
the port first because R is never refused. Under heavy read traffic the R beats
can fill the port for long stretches, and without a limit a writeback could
wait there for thousands of cycles while the request behind it runs into its
timeout. The buffer therefore counts the cycles in which the head is refused.
After 64 of them it sets ``dbuf_mem_ar_hold``, a register, and ``sch_mem``
loads no new read into AR while it is set. The reads already issued drain (at
most 32 reads of two beats), and the head takes the first cycle without a
beat, so it is refused at most 128 cycles in a row. A merging head can also
be refused with no memory data at all, because egress, memory and AMO reads
take the RAM's read port ahead of it, and a steady stream of egress reads
would keep it out. Those cycles count toward the 64 as well, and under the
hold a DAT-in merge takes the read port ahead of every read, so such a head
goes in the first cycle of the hold. The hold drops in the cycle after the
head is written, and the next head starts counting from zero.

We chose 64 cycles, the longest R burst that 32 open reads return, so that the
hold stays off as long as R leaves a gap at least that often, and the wait
stays far below any request timeout. A hold can cost the read stream up to one
memory latency, because AR stops until the head is in, and in that gap the
rest of the DAT-in backlog is written as well.

A read whose memory data comes back poisoned frees its buffer line, and sends
the Fetch only after taking a new line that counts toward the 56-line cap. The
recovery data arrives on DAT in, and a Fetch sent without such a line could
leave that data with nowhere to land. The tracker gives the poisoned line back
as soon as the read completes rather than holding it while it waits, because
that line may be one of the eight that reads and victims rely on. It takes the
new line on the pipe's allocation port in a cycle that S4 and the eviction
buffer leave free. When the Fetch fails or is aborted, the tracker reads home
memory again into the new line and forwards what it gets.

Memory master
=============

``sch_mem`` is the AXI4 master with 32 reads and 16 writes open. A request takes
a read or write slot when it is accepted and keeps it until its last R beat or
its B, and the slot number is the AXI ID. Each side keeps its waiting slots in
two class queues, home and mirror. Recovery reads for the partner go in the
home queue, because their latency is part of a target. Home requests go ahead
of mirror requests, and a mirror request that has waited ``STARVE_BOUND``
cycles is starved and goes ahead of home requests. Starved mirror requests and
home requests take turns, so neither class can hold the other back for good
(see "Scilla-HN interface", "Memory interface"). A beat with RUSER poison, or
an error response, poisons the bytes that the beat fills in the data buffer and
is logged.

A write is open from the cycle ``sch_mem`` takes it on a request port until its
B, whichever class it belongs to. A read is blocked while any write of its line
is open, and a write is blocked while an older write of its line is open. Each
class issues its oldest request that is not blocked, so a request held by a
write of its own line never holds up the requests behind it, and two writes of
one line leave in the order they came. For example, take a mirror read of line
X that waits for an open write of X, and a later mirror read of line Y. While
home reads keep coming, the read of Y goes once it has waited
``STARVE_BOUND`` cycles, and the read of X goes after the write's B, at once if
it has waited that long by then.

The wait is measured from a 21-bit cycle stamp taken when the request gets its
slot, together with a per-slot count of half laps of that stamp, so a request
held for more than 2^21 cycles (by AXI backpressure or by an open write of its
line) still counts as starved rather than young again. The wait counts every
cycle since the request was accepted, including those in which its line was
blocked.

Each side orders its slots with an age matrix. Row s has bit j set when slot j
joined its queue before slot s. A joining slot sets its row to every other
slot and clears its own column in the other rows, and the S4 read joins ahead
of a tracker or mirror-role read taken in the same cycle. A class picks the
eligible slot whose row has no bit among the eligible slots of that class.

Each read slot keeps one bit per write slot for the open writes of its line.
The bits are set when the read is taken, from the lines of the 16 write slots
and of the write taken in the same cycle, and later whenever a write of its
line is taken while it waits, by comparing the new write's line with every
waiting read. A write's B clears its bit in every read slot. A write taken in
the issue cycle is also compared directly, so a read and a write of one line
taken together go write first. Each write slot keeps the same record of the
older open writes of its line, taken when it is accepted. A home write held
behind starved mirror writes therefore still holds a later home read of its
line, and a mirror-role read waits for the mirror-role writes of its line in
the same way. The rule starts when the write is taken. A write that is still
waiting on a request port, because all 16 slots are in use, orders nothing, so
a client that posts writes must itself hold reads of a line until that line's
write has been taken.

No read is loaded into AR while the data buffer's ``dbuf_mem_ar_hold`` is
set. A read already presented stays on AR until it is taken. The hold is a
register in ``sch_dbuf`` and only gates the AR-free term, which is off the path
from the write compare to the AR address register. A cycle under the hold does
not count toward a mirror read's starvation bound in the checker and the proof,
because no read can be issued in it. A cycle in which a home read takes its
turn ahead of a starved mirror read does not count either. The checker and the
proof count those turns apart and show that each waiting mirror read sees at
most one more of them than starved mirror reads issued ahead of it.

The turn is one register per side (``rd_home_turn``, ``wr_home_turn``). It is
set when a starved mirror request is issued while a home request is ready, and
cleared when a home request is issued (on the read side, also by the S4 direct
path). While it is set and a home request is ready, the home request goes
instead of the starved mirror request. Take a partner whose record stream keeps
one mirror write starved at all times. Without the turn, a home write of dirty
data would stay behind that stream for as long as it lasts. With it, the home
write goes after at most one more mirror write. The register only gates the
starved flag after the class picks, so the queues' picks and the line compare
in front of them are unchanged.

An idle ``sch_mem`` loads its AR register straight from S4 so that a miss
reaches AR in 6 cycles. The S4 read goes straight to AR when AR is free, no
mirror read is starved, no home read can go and no write of its line is open.
Otherwise it joins the home queue.

The same-cycle compare is made against both requesters' lines before the
write arbiter's grant picks one, because the grant depends on the requests'
valids. Each read slot's starvation (its stamp age against ``STARVE_BOUND``, or
three half laps) is worked out for every slot at once, and the mirror pick only
selects its flag. The longest path of the unit now runs from a write request's
line through that compare and the class picks to the AR address register.
``make synth-units`` gives it 10.3 ps of slack at 2.5 ns by the layout estimate
with the home turn in (1.3 ps before the turn was added), so logic added on
that path needs a register stage of its own. It gave 38.5 ps before the AR hold
was added, although the hold input starts none of the 200 worst endpoints'
paths in the report.

After the mirror role has been promoted (``min_promoted``), a home read or
write of a line whose slice hash names the partner goes to the mirror region,
where the mirror copy is. Address bit 52 is worked out from the slice hash
when the request takes its slot and is kept beside the line, and the same-line
checks still compare lines as the ports give them, because one line address
is only ever used in one region. While promoted, the S4 read no longer loads
AR directly and goes through the home queue, so the hash (twelve 4-bit groups
folded by XOR) stays off the AR path. This costs a promoted slice one cycle
of AR latency.

Mirroring
=========

Record stream
-------------

The home keeps the mirror consistent with a stream of records that ``sch_mout``
sends on SNP in order, numbered, with an end-to-end window of 32 unretired
records. ``sch_mout`` queues 16 records. A snoop or grant to an agent is sent
only after its record is in that queue. The mirror retires a record when it has
finished it, and MirrorAck returns the retirements as window credits.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Record
     - Sent when
     - Mirror action
   * - Inv
     - ownership goes to an agent
     - makes the shadow entry, returns MirrorAck
   * - Grant
     - ownership is granted to agent Z
     - the shadow entry names Z as owner
   * - OwnerSnoop
     - owner Z gets Inv, Dgd or a back-invalidation
     - consumes Z's writeback (or its crossing victim) and writes it
   * - Fill
     - a nearby agent's RdShared hits the SF in Shared
     - reads the mirror copy and sends it to the agent
   * - Fetch
     - a home read came back poisoned
     - reads the mirror copy and sends it to the home
   * - HomeWrite
     - an AMO result or IO write changed the line
     - takes the home's data and writes it
   * - Stop
     - mirroring is being turned off
     - acknowledges, then drops late copies
   * - Handover
     - the failover drain has finished
     - promotes

A Shared grant from memory leaves the mirror copy valid and sends no record.
Every ownership grant of a mirrored line waits for the mirror's MirrorAck as it
would for any sharer, except when the mirror is the only copy to invalidate
(the line is Unowned, or Shared by the requester alone). Then the grant leaves
without waiting, and the tracker keeps the line Busy until the MirrorAck
arrives. This is the early grant of the FT2 protocol ("Fault-Tolerant
Distributed Shared Memory on a Broadcast-based Interconnection Architecture",
section 4.4). For an Upgrade from the sole sharer the grant and its records
leave in the same S4 dispatch, so mirroring costs the upgrade no cycle.

For a RdOwn of a mirrored line that reads memory, the Grant record is queued
only once the home holds good data. If the read came back poisoned, the Fetch
goes first and the Grant record follows the recovery. The OwnAck still follows
the Grant record. Were the Grant queued in S4, the mirror could see the new
owner named before the Fetch and, under rule 3, hold the Fetch for a victim
from an owner that does not have the line yet.

An ownership grant of an owned line sends the OwnerSnoop of the old owner and
then the Grant naming the requester, with no Inv between them, because the
Grant record places the shadow entry itself. The RTL and the message model both
use this order. The model also fixed when Stop may go: only once no tracker or
eviction entry still owes a record. Transactions decided after the drain
starts send no records, and their grants and snoops are marked not mirrored.

Records at the home
-------------------

S4 writes the records of a decision into two slots that ``sch_mout`` queues in
one cycle, slot 0 first. An owned victim's OwnerSnoop takes slot 0, the first
record of the transaction (Inv, OwnerSnoop or Fill) follows it, and an Upgrade
that keeps its data adds its Grant. A decision that needs a slot while
``sch_mout`` reports no room is answered Retry, so S4 never waits for the
stream. Every other record comes from the tracker that owes it, on a port that
``sch_mout`` serves behind S4.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Record
     - Queued by
   * - Inv, OwnerSnoop, Fill
     - S4, with the snoop of the same decision
   * - OwnerSnoop of a victim
     - S4, slot 0 of the dispatch that takes its way
   * - Grant of an UpgradeAck
     - S4, beside the Inv
   * - Grant of an OwnAck
     - The tracker, once its data is good, and the OwnAck waits for it
   * - Fetch
     - The tracker, after a poisoned read has a recovery line
   * - HomeWrite
     - The tracker, at the write of the merged line. HomeData follows on the
       tracker's own DAT port, addressed to the partner.

Each tracker and eviction entry counts the records queued for it, and each
retirement that ``sch_mout`` reports by id counts one back. The line stays Busy
until the count is zero. A held grant waits only for the first retirement of its
transaction, which is the Inv or OwnerSnoop, because retirements come in
stream order. The trackers also tell ``sch_mout`` whether any of them may still
queue a record, and Stop waits until none may. An abort sets every count to
zero, drops records not yet queued and turns an open Fetch into a home read,
whose grant is then marked not mirrored. An open Fill ends as described under
"Mirror fills" below.

Mirror sender
-------------

``sch_mout`` keeps the 16-record queue in flops, because the S4 dispatch can
write two records in one cycle (slot 0 ahead of slot 1). Only the record fields
are stored, and the source, target and sequence number are added as a record
leaves. ``mout_pipe_room`` is registered and is high while at least two entries
are free.

A tracker record is not queued. The tracker port is ready only in a cycle in
which the queue is empty, S4 cannot write and egress takes the record, so the
record is on its way before anything its tracker sends afterwards. This keeps
an OwnAck behind its Grant record and HomeData behind its HomeWrite record
even when the window is full. A tracker record that waits drops
``mout_pipe_room`` in the next cycle, so S4 stops adding records (its
decisions that need one are retried) until the queue has drained and the
tracker record has left. For example, a Grant record offered while three S4
records are queued and credit is available leaves four cycles later.

A record leaves for egress while fewer than 32 are unretired. Its tracker or
eviction id then enters a 32-entry window FIFO in send order, with a flag that
is clear for Stop and Handover. A MirrorAck (or a HandoverRefused that is
taken) adds its credits to a count of
retired entries, and the FIFO hands back one retirement a cycle
(``mout_retire_valid``). The window counts an entry until it has been handed
back, so a MirrorAck of 32 reopens the window over 32 cycles. Records are
sparse next to the one-a-cycle retirement, so we do not expect this to matter.

Snoops and records share SNP out. In ``sch_top`` a snoop from ``sch_snp`` is
held while ``sch_mout`` offers a record, so a snoop decided in the same S4
dispatch as its OwnerSnoop or Inv record leaves after it. When the window is
full the records wait and the snoop does not, so the snoop can then leave
first. Holding it for the window needs each snoop to know how many records
were queued with it, which ``sch_snp`` does not keep yet.

Turning mirroring on clears the sequence number and sets
``mout_pipe_mirrored`` in the next cycle. Clearing ``CTRL.MIRROR_ON`` drops
``mout_pipe_mirrored`` and ``mout_pipe_fill_en`` at once, so S4 makes no more
records, and a request that waits in its park entry for record room is offered
again. The trackers raise ``trk_mout_rec_owed`` while any tracker or eviction
entry decided as mirrored may still queue a record (a Grant after good data, a
Fetch, a HomeWrite or an OwnerSnoop). Stop is queued once that is low, no
tracker record is offered and three cycles have passed since the drain started,
which covers a record decided in the cycle the drain began. The drain ends when
Stop has been retired and the queue and window are empty. An abort clears the
queue and the window in one cycle and pulses ``mout_abort``, and no retirement
is handed back for a record queued before it. The same cycle loads the fill
wait, a single down-counter in ``sch_mout``, with ``MIRROR_TIMEOUT``. When it
runs out, ``mout_fill_wait_end`` pulses to every tracker, exactly
``MIRROR_TIMEOUT`` cycles after ``mout_abort`` (with zero, in the same cycle).
A later abort loads it again. While mirroring is off, tracker records are taken
and dropped, so that a tracker that sends one after an abort does not hang.

A tracker that will send a HomeWrite (an IO write, an AMO, or a read that
snooped every agent) owes it from allocation until its record is taken, not
just while the record waits. An AMO learns its new word only when
``sch_trk_amo`` raises ``amo_done``, which can be hundreds of cycles after the
launch, so a debt that ended at launch would let Stop leave first, with the
HomeWrite and its HomeData behind it. The debt also ends when the AMO's word
comes back poisoned (nothing is written), when an abort clears the entry's
mirrored flag, or when the entry is freed. The last case covers a read that a
DCT owner or a mirror fill answered without our data. Handover waits on the
same flag, so it follows every HomeWrite too.

``mout_early_ok`` is cleared at turn-on and set by the first MirrorAck that
retires a record, or by an abort. A stray MirrorAck with nothing unretired does
not set it, because it may be a late answer from before the turn-on. While it is
clear, S4 marks every ownership grant of a mirrored line as held, so the grant
waits for the retirement of its Inv or OwnerSnoop. A tracker allocated in that
gap also keeps its OwnAck or UpgradeAck back until the flag is set. The tracker
samples the flag at allocation, because a grant decided before a drain must not
wait on a later turn-on that may never send a record. Once the first MirrorAck
is in, the sole-sharer Upgrade leaves in its dispatch again.

A Fill record that leaves for egress closes its requester's request at ingress,
as a forward does, and ``sch_mout`` reports it to the tracker one cycle later
(``mout_fill_sent_valid``). The tracker then marks its own DataAck, should the
fill become a home read, as one that closes nothing. A Fill that an abort drops
before it leaves closed nothing, so the DataAck of that tracker closes the
request.

Mirror receiver
---------------

``sch_min`` holds the stream queue (32 records, the size of the window), the
shadow directory, and a pool of 64 descriptors whose data sits in a 64-line
mirror data pool. Every writeback copy and every HomeData takes a descriptor,
and the descriptor's number is also its line in the data pool.

The pool keeps one list per source (the 32 agents and the partner home), as the
receiver of "Fault-Tolerant Distributed Shared Memory on a Broadcast-based
Interconnection Architecture" (section 3.3) does, but without pointers. Each
descriptor stores its source, line, opcode and XID, and a 64 by 64 age matrix
holds one bit per pair of descriptors, set when the other one arrived first. A
search compares every held descriptor with the key (source and line for a
copy, XID for HomeData) and the matrix picks the oldest match in the same
cycle. The engine can therefore take an entry from anywhere in a source's
list, oldest first, and no message waits behind an unrelated one from the same
agent. A new descriptor is made younger than every other one by clearing its
column and setting its row to the descriptors in use. Linked lists would have
needed a walk to find the oldest match of a line.

.. list-table:: Descriptor states
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - Filling
     - First beat in, second beat awaited
   * - Held
     - In its source's list, waiting for the engine
   * - Queued
     - Taken by the engine, waiting for its memory write
   * - Writing
     - Memory write issued, freed by its write response
   * - Reading
     - Line of a Fill or Fetch in a read slot

Copies allocate the lowest free line and always leave one free for the
engine's reads, which allocate the highest. Each held descriptor counts the
records retired since it arrived and is dropped (and logged) at 48, and Stop
drops every held one. While mirroring is stopped, copies are dropped without a
log, but HomeData is kept because its HomeWrite can still be in flight.

A drain needs one more way out. Once mirroring is being turned off, the home
decides transactions without records, but the agents still copy every
writeback of a line they hold marked, so each snoop of such a line sends us a
copy that no record names. Hardly any record retires in a drain, so these
copies do not age. In ``top/failover_refused`` the promoted slice started its
own drain, and within 400 cycles 63 such copies (InvWB and DgdWB of its own
range) filled our pool, while its last HomeWrite waited for HomeData queued in
DAT in behind the next one.

Once Stop is in the stream queue, no record is taken behind it, so every record
that can still take a copy lies between the oldest record and Stop. Whenever
the pool is short (fewer than two free lines) while Stop waits, ``sch_min``
reads those records back, one a cycle, and the pool marks every held copy that
none of them names. A record names the copies of its own line, and an Inv or
Grant also names every copy of its set, because under rule 3 it can take the
copy of whatever line holds its way. HomeData and victims still to be checked
are never marked. The marked copies are logged as ``DAT_UNEXPECTED`` and
dropped one a cycle, which is what the retirement of Stop would have done to
them, because no record before Stop can take them. If the pool is still short
once they are gone, the sweep runs again. For example, with a HomeWrite and
Stop in the queue and 63 copies of other lines held, the sweep takes two
cycles, the drops 63 more, and then DAT in moves and the HomeData gets in.

The sweep runs only behind Stop. Handover ends a failover drain, in which the
home answers new requests with Retry, so it decides no transaction without a
record.

The shadow directory has the SF's geometry, and the home's records name the
set and way, so it never overflows. It is one RAM with a row per set and a
read and a write port (``sch_ram_1r1w``), because the engine reads a row and
writes one in every cycle. Synthesis tiles it from one-read one-write register
file macros, 208 of them at 2,048 sets (``make synth TOP=sch_min``). Banks of
single-port RAM with a posted write buffer, as in the SF, would have to hold a
job whenever its bank must drain the buffer in the same cycle. An entry holds
the tag, the owner, a valid bit, an owned bit and a lost bit under SECDED, and
exists while the line is Exclusive at the home and the mirror copy is stale. A row is read when a job starts and
corrected in the next cycle. A row with an error is written back when its job
acts, corrected, and the error is logged. An uncorrectable entry reads as empty
and sets the lost bit in every entry of its set, which then fails every Fill
and Fetch of the set until the next clear walk.

Each row also holds one owned bit per way (valid and owned) under a SECDED code
of its own, so that we can still tell whether a lost entry was owned. The bits
are rebuilt from the entries with every row write, and a row whose owned bits
have an error is written back when it is read, without an event. Their decoder
runs in the correction stage beside the entries' decoders and does not depend
on them. A single error is corrected, and a lost way then counts as owned
exactly when its corrected bit says so. When the owned bits are uncorrectable,
no lost way of that read is counted as owned. Handover then waits for every
good owned entry, and, if a lost entry was owned, for good. We chose the wait
over an early retire because an early retire promotes a stale mirror copy
silently, while a Handover that does not finish is seen by software
(``IRQ.MIRROR_TIMEOUT`` at the old home). The owned bits are stored in way
order with their check bits around them, so a row dump reads directly.

The receiver counts the owned entries it writes and the owned ways it loses.
A lost entry reads as empty, so it is never taken off the first count, and
Handover is done once the first count is no larger than the second and every
mirror write has had its B. For example, if agent 7 owns line B and agent 8
owns line C, and the entry of B is lost, the counts are 2 and 1, and Handover
waits for agent 8's VictimWB of C but not for agent 7's of B. Had an invalid
way of that set been lost instead, the counts would be 2 and 0, and Handover
would wait for both. From then on the engine starts no job, so nothing more is
written to the mirror region, and the receiver promotes (``min_ras_promoted``)
when Handover retires behind every earlier record. A promoted receiver logs and drops
every record, drops held copies with an event and later copies without one,
and logs HomeData once per line.

Handover is answered by what the slice's own failover as home is doing
(``mout_min_failover_busy``, from the start of that failover until it ends).
The receiver decides when Handover acts, which is once every earlier record
has retired, the writes are done and the counts above allow it, and an
accepted or refused Handover retires in that same cycle.

.. list-table:: Answers to Handover
   :header-rows: 1
   :widths: 34 66

   * - Own failover
     - Answer
   * - Not under way
     - Accept: the Handover retires, the receiver promotes and the MirrorAck
       counts it
   * - Under way, own slice id lower than the partner's
     - Refuse: the Handover retires without promotion. The next answer on RSP
       is HandoverRefused in place of a MirrorAck, and its ``RSP_CREDITS``
       covers every retirement not yet acknowledged, the Handover's own
       included. Records are taken again from the next sequence number.
   * - Under way, own slice id higher
     - Yield: ``min_mout_failover_yield`` is asserted and held until
       ``mout_min_failover_busy`` drops, so the home ends its own failover as
       a refused start. The Handover waits like any waiting record and is
       then accepted.

For example, when both slices start failover at once, the lower slice refuses
the partner's Handover and completes its own, while the higher slice yields,
gives up its own failover and then accepts the Handover of the lower one.

Ordering engine
---------------

The ordering engine takes records in sequence order under three rules.

1. A VictimWB is matched to the grant that gave ownership. It is written as
   soon as the shadow entry of its line names its sender, and until then it
   waits in its list for that Grant record.
2. An OwnerSnoop of Z for line L takes Z's InvWB, DgdWB or VictimWB of L. If
   the shadow entry no longer names Z, the victim has already been written and
   the record finishes at once.
3. Any other record that would change an entry naming owner Z (an Inv or Grant
   of the same line, even to Z again, or another line taking the same set and
   way), and any Fill, Fetch or HomeWrite of a line whose entry names Z, first
   takes Z's writeback copy of that line, normally its VictimWB, or after a
   lost SF entry the InvWB or DgdWB with which Z answers the broadcast Inv. The
   home lets such a record follow only after it has absorbed that victim, so
   the victim's copy is on its way to the mirror as well.

Rule 3 is what keeps a Fill or Fetch from reading a copy made stale by a victim
copy still in the fabric.

The data pool must never block DAT in for good, because the HomeData and
copies that the first record waits for may be queued behind a copy that finds
no room. Copies take a line only while two are free, so at most 63 lines hold
copies and HomeData. A victim whose entry names its sender is written at once
and drains through ``sch_mem`` without DAT in. Every other copy waits for a
record, and while mirroring is on that record was queued at the home, in
flight or in the stream queue when the copy was sent (at most 16 + 32 = 48
records), so a copy that none of them takes is dropped once 48 records have
retired. The stream only stops retiring for good in a drain, when copies
without records keep coming. A snoop that the home decides in a drain is of a
line whose records have all retired, because the home keeps a line Busy until
its MirrorAck, and no record follows Stop. The sweep behind Stop (see "Mirror
receiver") therefore finds no record of that line and drops the copy. What
stays held is what the at most 31 records ahead of Stop name, and the first of
them waits only for flits still in the fabric or in DAT in.

That leaves room for the first record as long as what the records behind it
name takes no more than 61 lines. This holds while each of the 30 names at
most two (a copy and its HomeData), but we have not proved a bound for every
mix of records. A copy of the drain whose line shares its set with an Inv or
Grant ahead of Stop is also kept, because the sweep matches those records by
set. The sweep also needs Stop in the stream queue. The copies of a drain can
fill the pool while the window still has room, and the window can then fill
with records of transactions decided before the drain that finish late (the
HomeWrites of slow AMOs, for example). If 31 or more records then follow the
first one, Stop waits at the home for window room and never reaches us, so the
sweep does not start. ``top/mirror_off_window_full`` builds this case with 32
and with 40 slow AMOs, and the drain hangs. Holding every transaction of a
drain that snoops an owner until Stop has left the home would close this gap,
and it is not built. ``top/mirror_off_set_kept`` builds the set case with
five Grants ahead of Stop and 70 copies in their sets, and that drain hangs
as well, while the same drain with the Grants in other sets ends. The unit cases
``sch_min/drain_orphans_same_set`` and ``sch_min/drain_orphans_queue_full``
build the same two cases at the receiver alone. No test has shown the
unproved bound. All three are listed among the known issues.

The engine is a pipeline of four stages and starts one job per cycle, the next
record in sequence order or a victim check (a VictimWB that has arrived, to be
matched against the shadow entry). Records and victim checks take turns when
both are waiting. Every stage moves every cycle, and no stage stalls.

.. list-table:: Engine stages
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - Pick the job and read its shadow row
   * - S1
     - Correct the row (SECDED over 16 entries)
   * - S2
     - Compare the row with the line, pick the pool key (the record's owner,
       or under rule 3 the owner that the entry names) and search the pool
       (the 64-entry compare and the oldest pick)
   * - S3
     - Compare the row again and act: write the row, take a copy for its
       memory write, hand a Fill or Fetch to a read slot, retire, or wait

A job needs the row as the jobs ahead of it left it. The row written in S3 is
forwarded to a job of the same set in S1 and in S2, and a one-row register keeps
the row written in the cycle before, because a read of the row being written
returns the old one. The Inv and Grant of one dispatch (same set, consecutive
sequence numbers) therefore go through on consecutive cycles. The job right
behind the writer has already searched the pool with a key taken from the old
row. S3 takes the key again from the forwarded row, and if it differs, the job
starts again. With Inv and Grant it never differs, because the Grant searches
with its own owner in either case.

Every search also has to see what the jobs ahead of it did. The job in S3 is
the only one that takes copies, allocates a read slot or a pool line, or
changes the counts, so only the job right behind it can miss a change.
Read-slot and free-line checks are made in S3 from the live state. A copy
taken in the cycle before is compared with what the search found, and a job
that found it starts again (job 1 takes d1 while job 2, same source, searches;
job 2 never acts on d1). A Fill or Fetch also treats the line of that take as
having a queued write. It waits until every write of its line taken from the
pool has been accepted by ``sch_mem``, which holds the read behind that write.
Drops of stale and swept copies wait until S2 and S3 are empty.

A record that has to wait (rules 2 and 3, a HomeWrite without its data, a read
with no slot or with a write of its line still queued, or Handover) is sent
back. Every record behind it in the engine is dropped, and the records start
again in order from it once the pool changes (or, for Handover, once a record
retires, a victim check changes the owned counts, or our own failover ends). A record that takes a victim under rule 3,
or whose search went stale, starts again at once. Victim checks in the engine
go on, and one whose search went stale is checked again later. Records act and
retire in sequence order, and an accepted Handover drops every job behind it.

A row read with an error is written back and logged when its job acts. One
event can be held, so if a second job finds an error before the first event is
out, that job starts again and reads the row once more.

Mirror fills
------------

The home directs every fill, so the directory stays exact and early grant stays
safe. When mirroring is on and a RdShared from an agent in the nearby mask hits
the SF in Shared, the home adds the sharer in S4 and sends a Fill record instead
of reading its own memory, and the mirror sends the data with the home's
tracker id. A miss always reads home memory, so the AR target holds with
mirroring on. The requester's CompAck goes to the home as usual. A poisoned
mirror read answers FillFail and the home reads its own memory.

An abort must not give the requester a second answer. A partner that has
stopped answering MirrorAcks may still serve a Fill record that has left, so a
tracker whose Fill had left (``mout_fill_sent_valid`` seen, or seen in the
cycle of ``mout_abort``) keeps waiting after the abort. Its CompAck ends the
transaction as usual. A FillFail, or the end of the fill wait in ``sch_mout``,
makes it read home memory and send a DataAck that closes nothing, and the
CompAck for that DataAck ends it. An abort after mirroring has turned on again
leaves it waiting and restarts the shared wait. A Fill still queued at the
abort never reached the partner, so its tracker reads home memory at once. For
example, with ``MIRROR_TIMEOUT`` at 4,096, a Fill that left ten cycles before
the abort and that the partner never serves gets its DataAck a little over
4,096 cycles after the abort (the memory read comes on top). The line stays
Busy all that time, and other requests for it park behind the tracker.

Ingress sends a FillFail from the partner to the trackers and logs nothing for
it, unless its id is not a tracker's. The trackers decide alone whether one was
awaited, and log ``RSP_UNEXPECTED`` for a FillFail that names no tracker with an
open Fill or Fetch. A tracker still waiting on its Fill after an abort counts as
open, so its FillFail is taken without a log entry. A FillFail for a Fill that
an abort dropped, for a Fetch, or while mirroring is off with nothing waiting is
logged. The mirror logs ``MIRROR_FILL_FAIL`` when it sends one.

Poison recovery
---------------

A poisoned home read of a mirrored line sends a Fetch record. The mirror reads
its copy at home priority and returns it on DAT, and the home replaces the line,
grants it and rewrites its own copy. A line that is not mirrored, or whose
mirror copy is poisoned too, goes out with its poison bit set and is logged.

Failover
--------

Failover is a drain and a handover, started by software or by the error
threshold at the home whose memory is failing. The home answers new requests
for its range with Retry, answers every header held in its retry list with
Retry and stops replays and RetryGrants until the handover is done, drains its
trackers, walks its SF through the eviction buffer to recall every line
(writebacks reach the mirror as usual, and home reads use Fetch), and then
sends Handover. Once the mirror has applied
every earlier record and its memory writes are done, it promotes: its hash
check accepts the partner's range, partner lines map to its mirror region, and
its own SF (with full tags) starts empty for them. The old home then grants
every retried agent and answers each request for its former range with an error
response naming the new home. Mirroring of the survivor's own range is turned
off by the drain below. Handover is answered, and the old home keeps its range
until the answer comes. A mirror whose own failover is under way refuses the
partner's Handover when its slice id is the lower one, and otherwise makes its
own failover end first (see `Failover at both slices`_).

The failover state of the home lives in ``sch_mout`` beside the mirroring
state, because the drain ends with a record and the handover comes with that
record's MirrorAck. Two states are added to the four of the mirror sender.

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - State
     - Mirrored
     - Meaning
   * - OFF
     - no
     - Mirroring off. ``CTRL.MIRROR_ON`` turns it on unless the slice has
       handed over or been promoted.
   * - ON
     - yes
     - Mirroring runs. A failover start is taken only here.
   * - DRAIN, STOP
     - no
     - The mirroring drain and its Stop (see `Turning mirroring off`_)
   * - FAILOVER
     - yes
     - Failover drain, until the walk has ended and Handover is queued, or
       until the receiver yields. Clearing ``CTRL.MIRROR_ON`` has no effect
       here.
   * - HANDOVER
     - no
     - Handover queued or sent, waiting for its MirrorAck or HandoverRefused

A start in any other state, or once the slice has handed over or been
promoted, is logged as ``FAILOVER_REFUSED`` on the sender's error port (node
the partner) and changes nothing. A start that comes in the cycle in which
``CTRL.MIRROR_ON`` is cleared is taken, and the clear is ignored like any clear
during the drain.

.. list-table:: Failover signals of the home
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Meaning
   * - ``mout_fo_draining``
     - State FAILOVER or HANDOVER. Ingress retries requests, and the walk
       runs.
   * - ``mout_fo_handed_over``
     - Set when Handover retires, held until reset
   * - ``mout_ras_failover_done``
     - One-cycle pulse at the handover, raises ``IRQ.FAILOVER_DONE``
   * - ``mout_ras_mirror_on_clear``
     - One-cycle pulse at the handover and at a failover abort. ``sch_ras``
       clears ``CTRL.MIRROR_ON`` on it.
   * - ``mout_ras_failover_refused``
     - One-cycle pulse when the failover ends as a refused start, raises
       ``IRQ.FAILOVER_REFUSED``
   * - ``mout_min_failover_busy``
     - To the receiver: state FAILOVER or HANDOVER, or a start taken in this
       cycle
   * - ``min_mout_failover_yield``
     - From the receiver: it holds the partner's Handover until the own
       failover has ended
   * - ``fo_recall_done``
     - From the walk: every set is empty and the trackers, park list, pipe and
       eviction buffer are idle

The recall walk (``sch_pipe_recall``) starts once no tracker is open, the park
list is empty and no request is in S0 to S4. The eviction buffer need not be
empty, because a way that an older entry still holds is pinned like any other.
The walk keeps a current set and offers S0 a recall op for it whenever the
eviction buffer has a free entry. The op carries the set and no tag. It picks
up the set's pins in S1 and S2 as a request does, and in S3 it raises
``pipe_sf_recall_s3``, so the SF chooses its victim among the valid ways only
and reports in ``sf_pipe_occupied_s3`` whether the set holds any valid entry.
If S4 has a victim, a free eviction entry and, for an owned line, room in the
record queue, the way moves into the eviction buffer exactly as the victim of a
miss does (OwnerSnoop record, back-invalidation, owner writeback) and is
written invalid. Otherwise the op does nothing and a later op tries the set
again. The first op that finds the set empty moves the walk to the next set,
and ops of the old set still in flight are ignored. Ops of one set pass S3 every
other cycle under the same-set rule, and the S4 forward pins the way just
taken, so a set of 16 owned lines takes at least 17 ops and the walk is paced by the
eight eviction entries. ``fo_recall_done`` is raised when the last set is empty
and everything is idle, and held until the drain ends, since ingress retries
every request and nothing can open a tracker again.

``sch_mout`` queues Handover by the rule it uses for Stop: once
``fo_recall_done`` is high, no tracker owes or offers a record and S4 writes
none in that cycle. The state moves to HANDOVER, which drops
``mout_pipe_mirrored``, so no record can follow Handover. Handover carries no
retirement for a tracker. When it retires, the queue and window are empty, the
state returns to OFF, ``mout_fo_handed_over`` is set, and the two pulses above
go out. ``sch_ras`` clears ``CTRL.MIRROR_ON`` a cycle later, so the sender
ignores ``ras_mirror_on`` for that cycle, and from then on ``sch_ras`` ignores a
write that sets it while ``STATUS.HANDED_OVER`` or ``STATUS.PROMOTED`` is set.
It also clears ``CTRL.MIRROR_ON`` on the rising edge of ``min_ras_promoted``,
which turns the promoted slice's own mirroring off by the usual drain. A CTRL
write in the cycle of either clear is newer, so it wins.

``CTRL.MIRROR_ABORT`` in FAILOVER, or in HANDOVER while Handover has not yet
left for egress, acts as the mirroring abort: the queue (with a queued
Handover) and the window are cleared, ``mout_abort`` turns awaited MirrorAcks
into retirements and open Fetches into home reads, open Fills end as under
"Mirror fills", ``MIRROR_ABORT`` is logged and ``IRQ.MIRROR_OFF_DONE`` is raised. It also pulses
``mout_ras_mirror_on_clear``, and the walk stops as ``mout_fo_draining`` falls.
Once Handover has left, the partner may promote at any moment, so an abort
from then on is ignored without a log entry and the home waits for the
MirrorAck of Handover. Otherwise the model finds two homes for the range: the
abort ends the failover here while the record already on its way promotes the
partner. An abort that comes while Handover is at the head of the queue holds
the offer to egress back for that cycle, so the two can not cross. Recall ops already past S0 when
the drain ends still finish, so up to four more lines may be moved into the
eviction buffer. That costs their holders a reload and nothing else.

Failover at both slices
~~~~~~~~~~~~~~~~~~~~~~~

Each start sees only its own slice mirroring, so software can start a failover
at both slices of a pair and both drains run. We settle it where Handover
retires at the receiver, because that is the one place that sees both
failovers: its own through ``mout_min_failover_busy`` and the partner's through
the record. The receiver decides in the cycle in which Handover would retire:

* Busy low: accept as for a single failover. ``min_ras_promoted`` rises in the
  next cycle, and from then on ``sch_mout`` refuses any start.
* Busy high and ``strap_slice_id`` lower than ``strap_partner_id``: refuse.
  Handover retires without promotion, and the receiver sends one
  HandoverRefused whose ``RSP_CREDITS`` counts the retirements not yet
  acknowledged, Handover included, in place of that MirrorAck. It then expects
  the next ``SNP_SEQ`` as after any record.
* Busy high and the own id higher: raise ``min_mout_failover_yield`` and hold
  Handover until busy falls, then accept.

Busy includes a start taken in the same cycle, so a start can not slip in
between the decision and the promotion. Such a start is taken, sees the yield
in FAILOVER and ends there, which is what the specification gives for a start
during the yield.

In ``sch_mout`` a yield in FAILOVER ends the drain in the next cycle. The state
returns to ON, which keeps ``mout_pipe_mirrored`` high, so records already
queued leave as usual and the pipe goes on making records. The yield also
blocks ``handover_push`` in its cycle, so a walk that ends together with the
yield queues no Handover. In HANDOVER the yield changes nothing. The own
Handover is queued and can not be called back, and the partner, which waits
for its own answer with the lower id, will refuse it.

A HandoverRefused is routed by ingress to ``sch_mout`` like a MirrorAck. It is
taken only in HANDOVER once Handover has left, and only when its credits equal
the unretired count exactly, since Handover is the last record in the window.
Its credits then retire the window as a MirrorAck's would, and a ``refused``
flag makes the empty window end the failover as a refused start instead of the
handover. The state returns to ON, ``seq`` simply goes on, and no
``mout_ras_mirror_on_clear`` is sent, so ``CTRL.MIRROR_ON`` stays set. Any other
HandoverRefused is logged as ``RSP_UNEXPECTED``. With a full window the drain
ends 34 cycles after the HandoverRefused reaches ``sch_mout`` (unit testbench,
``failover_refuse``), one retirement a cycle plus two.

Both ends log ``FAILOVER_REFUSED`` with the reason in the id, 1 for the
HandoverRefused and 2 for the yield, and pulse ``mout_ras_failover_refused``.
An ignored start keeps id 0. The sender's error port queues its events in this
order: unexpected answer, abort, refused end, ignored start. When the drain
ends, ``fo_draining`` falls and the recall walk and ingress behave exactly as
after an abort, so the retry list grants every refused request and serves it
here.

For example, with slices 2 and 3 started in the same cycle, slice 3 may queue
its Handover first. It reaches slice 2, whose drain still runs, and is
refused. Slice 3 serves its range again (id 1 in its log). Slice 2 later sends
its Handover, slice 3 is no longer busy and accepts, and slice 2 hands over.
Had slice 2 been first, slice 3 would have yielded, ended its drain (id 2) and
then accepted.

Ingress takes three levels from the failover state. They are tied low in a build
without ``MIRROR_EN``.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Input
     - From
     - Effect in ingress
   * - ``fo_draining``
     - mirror sender
     - Requests other than CleanEvict are answered Retry, the list's stage
       turns held headers into refused ones, and nothing is reserved
   * - ``fo_handed_over``
     - mirror sender
     - The own range fails the range check, and ``WRONG_HOME`` names the
       partner
   * - ``min_promoted``
     - mirror receiver
     - The partner's range passes the range check, and agents' writebacks of
       its lines are home data

While the drain runs, a request that passes the checks is answered Retry and
kept in its agent's list as a refused entry, so it gets its RetryGrant once the
list runs again. A new request goes to the tail of the list and waits at the
REQ head until the stage has turned every held header of its agent, which keeps
the refused entries first. A resend on a live reservation goes to the head, and
ingress gives its tracker back on the release input of ``sch_trk``. Two more
kinds of request are taken back when the drain starts, because they were
reserved but have not entered S0: a replay waiting in the replay queue (it is
answered Retry) and a RetryGrant still waiting in its answer queue (it is not
sent, and its agent already holds its Retry). Both return to the head of their
list and give their tracker back. A tracker is given back only while no header
on its reservation has entered S0, so a reservation is never released while
its header is in S0 to S4. Headers already offered to S0 are withdrawn, because
only CleanEvicts are offered during the drain. CleanEvicts, victims and other
DAT are taken as usual.

When the drain ends with the handover, the list runs again and grants every
refused request in turn. Its resend fails the range check and gets ERR_RESP
``WRONG_HOME`` naming the partner, and its tracker is given back with the
answer. A CleanEvict for the former range is logged and dropped like any
CleanEvict that fails a check. When the drain ends with an abort or as a
refused start, the same grants are served here as usual.

Turning mirroring off
---------------------

Turning mirroring off is a drain. The home stops sending new records and Fills,
sends Stop and waits until its window is empty, so every tracker gets the
MirrorAck it waits for. The mirror finishes every record before Stop and then
sinks and drops late writeback copies. If the partner does not answer within
``MIRROR_TIMEOUT`` (it was reset, or is broken), software can abort. The home
then counts every awaited MirrorAck as received, turns open Fetches into home
reads, clears the window and logs the abort, and the drain ends there. An open
Fill whose record had left waits up to ``MIRROR_TIMEOUT`` more cycles for the
partner (see "Mirror fills"), so software must make sure that the partner sends
no FillData after that, for example by resetting it within the time. Turning mirroring on
needs both copies initialized by software first, and is not allowed while
traffic runs.

Memory map and reset
====================

A home line is at its physical address on AXI, and a mirror line at its
physical address with the top AXI address bit (bit 52) set. A slice reset clears
all control state and starts the SF and shadow directory walks. It returns no
credit until reset ends, and no REQ or SNP credit until the walks end. APB works from the
first cycle after reset. The fabric links and the memory port are reset with
the slice. The directory is lost, so a reset is defined only together with a
reset or flush of every agent's copies of the slice's lines. The partner must
turn mirroring off, or abort it, before either partner is reset.

The straps are static while out of reset, so ``sch_top`` samples them into
flops every cycle and every unit reads the flops. This keeps the 30% input
budget of the strap ports off the deep logic that uses them (the data buffer's
masks, the tracker credits, the ingress checks and ``STATUS``). The flops have
no reset, because they reload every cycle and are known one edge into reset,
well before the reset synchronizer releases.

The register block registers ``PADDR`` and ``PSLVERR`` in the APB setup phase,
so nothing runs from ``PADDR`` to the APB outputs in one cycle. The read word
is muxed from the registered address in the access phase, so a read still sees
a status change made in the cycle before (for example ``MIRROR_DRAINING`` right
after ``CTRL.MIRROR_ON`` is cleared). ``PREADY`` is the block's synchronized
reset, so an access set up while the block is still in reset waits until it is
released. These flops have no reset, because they must hold through those wait
states.

Build options and sizes
=======================

``MIRROR_EN``, ``AMO_EN`` and ``DCT_EN`` are parameters of ``sch_top``. The
shipped builds are all three on and all three off. ``SF_SETS`` is 2,048 for
``make synth``, 256 for ``make pnr`` and smaller in tests.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Structure
     - Size
     - Notes
   * - Trackers
     - 64
     - ids 0 to 63
   * - Eviction buffer
     - 8
     - ids 64 to 71
   * - Park list
     - 32
     -
   * - Retry list
     - 256
     - 32 agents by 8 open requests
   * - SF
     - 16 ways by ``SF_SETS``
     - 8 banks, one posted row each
   * - Data buffer
     - 64 lines
     - at most 56 waiting on DAT in
   * - Victim staging
     - 32 beats
     - one per agent
   * - AXI reads, writes open
     - 32, 16
     -
   * - Input buffers per channel
     - 8
     - returned as credits after reset
   * - Mirror window, ``sch_mout`` queue
     - 32, 16
     -
   * - ``sch_min`` stream queue, descriptors, data pool
     - 32, 64, 64
     -

Budgets
=======

F is the harness fabric's one-way latency. Every figure below is computed at
the nominal F = 20 cycles and a memory latency of 40 cycles.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Budget
   * - 0.45 lines per cycle on DAT out, random read misses from 32 agents,
       mirroring on
     - A read holds its tracker for the port register (1), S0 to S4 (5), the
       AR register (1), memory (40), two beats (2), data out (3) and the grant
       and CompAck crossings (2F), in all 52 + 2F = 92 cycles. 64 trackers then
       give 64 / 92 = 0.70 lines per cycle, and 0.45 holds up to F = 45. A read
       that is retried once holds its reserved tracker idle for one more round
       trip of 2F + 9 = 49 cycles, so at worst 64 / 141 = 0.454 when every read
       is retried, just above the target. At 0.45 lines per cycle about 20 of
       the 32 AXI reads are open (0.45 times 44 cycles). The pipe sees 0.9
       headers per cycle (reads plus the CleanEvicts of the lines they
       displace), and posted SF writes keep bank stalls near zero. DAT out runs
       at 0.9 flits per cycle. Shared grants send no records.
   * - Random store misses from 32 agents (no target)
     - A store miss whose line later comes back as a dirty victim moves four
       beats through each port of the data buffer. The memory data and the
       victim are written, and the grant and the memory write are read. A read
       miss needs two beats a port. Each port moves one beat a cycle, so store
       misses can reach at most 0.25 lines per cycle, half the 0.5 that bounds
       reads (where DAT out gives the same figure). Trackers do not bind,
       because a store miss holds one for the 92 cycles of a read (64 / 92 =
       0.70 lines per cycle). With mirroring on, a store miss also sends two
       records (its Inv and its Grant), so the 32-record window admits 16
       misses per record round trip of 2F plus the mirror's own time.
   * - AR within 6 cycles
     - Port register in cycle 1, which is S0. S1 to S4 in cycles 2 to 5. The AR
       register is loaded from S4 when ``sch_mem`` is idle, so ARVALID is high
       in cycle 6, with no slack. If a stage must be split, AR launches
       speculatively from S3 on an SF and CAM miss and is cancelled when S4
       parks or retries.
   * - First beat within 3 cycles of the last memory beat
     - The last beat is written at its handshake cycle T, beat 0 is read at
       T + 1 (a 1R1W macro returns old data for a same-cycle read), the read
       data is registered into DAT out at the end of T + 2, and
       ``dat_out_valid`` is high at T + 3. No slack.
   * - Mirror-on upgrade at most 2 cycles slower
     - Early grant sends the UpgradeAck in the same S4 dispatch as its
       records, so 0 extra cycles while ``sch_mout`` has room and window
       credit.
   * - Poison recovery within 150 cycles
     - Record out 3, fabric F, stream head and read issue 5, memory 40, two
       beats and DAT out 4, fabric F, merge and data out 5, in all 57 + 2F = 97
       cycles. The limit holds up to F = 46.

The throughput test runs with an SF at least as large as the agents' caches
together, so evictions come only from set conflicts. With agents dropping
lines silently, every miss would evict, and 8 eviction entries held for 2F + 5
cycles each would cap the slice at 8 / 45 = 0.18 lines per cycle.

Under store misses the first limit met is DAT in, before the data buffer's
ports are full. Memory read data always takes the buffer's write port first, so
DAT in gets only the cycles that reads leave. Ingress also takes a dirty victim
in three steps (beat 0 into staging, then beat 1 and the staged beat into a new
line), and the beat 1 of the next victim waits until the pipe has taken the
previous one, which S0 serves after resends and replays. Victims therefore
queue in the fabric, and with them the owner writebacks that eviction entries
wait for. A miss that then finds the eviction buffer full waits in its park
entry with the claim, and the retry list reserves nothing while the claim is
held, so trackers stand idle although many requests wait in the list. With
mirroring on, the claim is more often held for record room, which drops for a
cycle or two each time a tracker queues the Grant record of an OwnAck. The
store test runs the slice at whichever of these limits it meets first. Note
also that the agents' caches hold 2,048 lines together and take about 8,000
cycles to fill at 0.25 lines per cycle, and longer at the rate the slice
reaches. A window that opens before they are full sees fewer victims than
misses and reads high, so a settled figure needs a warm-up of about 30,000 cycles (test plan, "Throughput warm-up").

Each stage must fit 2.5 ns at the slow corner. The 64-entry tracker CAM (S1),
SECDED over 16 entries (S2), the class and pseudo-LRU victim pick (S3), and the
64-bit AMO adder and comparators (the two ``sch_amo`` stages) are placed so that
no two of them share a stage.

Protocol models
===============

The protocol models and their results are described in "Scilla-HN protocol
models".
