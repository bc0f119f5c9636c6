Protocol models
===============

Two Murphi models check the SA context protocol and the per-SA ordering and replay pipeline before their RTL is
written. You run both with ``make model``, which calls ``model/run.sh``. The script translates each model with
rumur into C under ``build/model/``, compiles it with ``cc -O2 -mcx16 -pthread``, runs it for at most five minutes
and prints the state count and the result. Any error, violated invariant, deadlock, time-out or missing tool makes
the script exit with a non-zero status. The target is not part of CI.

Context protocol model
----------------------

``model/ctx_protocol.m`` describes the context cache, host memory and the command manager as agents that exchange
messages. Host memory receives read and write requests and answers them in any order. The command manager sends
lock, unlock and flush-line requests to the cache and receives a grant. A message that arrives in a state that
does not expect it stops the run with an error.

The model contains packets that are admitted, looked up, parked on an MSHR, queued with a pinned line, dispatched
and committed. Lookups run in admission order per tenant. A miss allocates an MSHR and either a free way or that
MSHR's own overflow line, and it waits for a write-back of the same SA to finish before the read is issued. A
fill releases the parked packets and then hands the line to a waiting command. Eviction of any unpinned,
unlocked line may happen at any time, which covers every victim policy.

Commands run one at a time. SA_ADD locks the line, installs the record and inserts the SPI. SA_UPDATE and
SA_DELETE first wait until every packet of the tenant admitted before the command has passed lookup. SA_UPDATE
then swaps the key in one step, flips the version bit and moves the pin count to the old-context entry. It
completes when that count reaches zero. SA_DELETE removes the SPI and marks the line deleted, waits for the pin
count to reach zero, writes the invalid record back and completes after the write response. FLUSH stops
admission for the tenant, drops its queued and parked packets, waits for its dispatched packets and fills, and
writes back and frees its line.

The outbound SA's numbers are leased. Every fill of it, and SA_ADD, sets its acknowledged numbers to zero and
sends a lease write, and the packets it releases, with every later hit, wait on the scheduler's hold until the
last open lease write of the SA is answered. That answer adds a lease of two numbers. Dispatch takes one
acknowledged number per packet, sends a renewal once half a lease or less is left and none is open, and takes the
SA's queue out of service when no acknowledged number is left, until the answer. Memory answers lease writes in
the order they were sent. A line is evicted only with no lease write open, which stands for the write-back
waiting for it.

Each SA is owned by its own tenant. SA 0 is outbound and is found by its index, SA 1 is inbound and is found by
its SPI. Every SA_ADD and SA_UPDATE installs a key equal to the command's serial number, so a wrong key can be
told apart from the right one.

The model checks the following properties.

=================  ==========================================================================================
Property           Check
=================  ==========================================================================================
Ownership          At dispatch the slot still holds the packet's SA and tenant, and the key read from the line
                   or the old-context entry is exactly the key of the version stamped at lookup.
Hitless commands   No packet admitted before an SA_UPDATE or SA_DELETE sees its effect at lookup.
Data               Every fill returns the newest record. Memory holds the newest record of every SA that is not
                   cached and has no write-back in flight. A cached line holds the newest record.
Structure          One line and one MSHR per SA, pin counts and the old-version count equal the packets that
                   hold them, and no second write-back or fill of one SA is ever in flight.
Lease              No number is issued without an acknowledged one left, or before the lease write of the
                   newest fill or SA_ADD is answered. Held packets wait only for an open fill lease, and no
                   packet of an SA whose fill lease is open is queued for dispatch.
Completion         SA_DELETE completes with an invalid record in memory, FLUSH completes with no line cached.
Deadlock           Every run ends with all packets committed or dropped and every command complete.
=================  ==========================================================================================

The run is finite, because admissions and commands have a budget. A state with no enabled rule is reported as a
deadlock (``--deadlock-detection stuck``), and the only rule enabled at the end of a complete run is a no-op that
requires every packet and command to be finished. Every transition consumes budget or moves a packet, a message
or a command forward, so the state graph has no other cycle, and every run therefore ends finished.

Pipeline model
--------------

``model/commit_pipeline.m`` follows one SA through dispatch, the lanes, commit and network egress, one clock
cycle per rule. The inputs of a cycle (a packet arriving, its sequence number and ICV result, each lane
advancing, egress taking a beat, and which ready tag commit takes) are the rule parameters, and every decision in
the cycle reads the state at the clock edge. A second start state makes the SA inbound.

Dispatch takes a free tag and a free lane. An outbound packet takes the next number from the sequence table, and a
non-ESN SA at the last number drops the packet and expires. An inbound packet runs the replay pre-check against the
window table. The new tag is linked behind the SA's last tag when that tag is live with the same generation. A
commit of that tag in the same cycle is bypassed. Packets of other SAs take and free tags at random, so tag reuse
at an empty pool and generation wrap are both reached.

Lanes finish in any order. An outbound lane writes its first cell before it finishes. An outbound tag is released
to egress when its predecessor is done and its first cell is written. It is done for its successor once it is
released and its egress has started sending it or its output is fully written. Egress sends one packet at a time,
a fully written released packet first in release order, otherwise the oldest released packet by cut-through.
Commit takes one tag per cycle. An inbound commit re-checks the window and sets the bit only after a good ICV.

=================  ==========================================================================================
Property           Check
=================  ==========================================================================================
Order              Commits of the SA follow dispatch order. Packets start on the network egress in dispatch
                   order, and a packet goes ahead only after its predecessor is done.
Sequence           Outbound sequence numbers on the wire rise by one with no gap or repeat.
Replay             The window never accepts a sequence number twice.
Ownership          The order chain never links into a tag of another SA.
Accounting         Every outbound packet that is not dropped at dispatch is sent exactly once.
Deadlock           A run that has not finished never reaches a state in which every cycle leaves the state as
                   it is (``--deadlock-detection stuttering``).
=================  ==========================================================================================

Sizes and results
-----------------

The sizes are the smallest at which requests collide. With two SAs and two ways both SAs always fit, so the
context model uses one way and two overflow lines, and the overflow lines are reached.

=========================  ========================================================================
Model                      Sizes
=========================  ========================================================================
Context protocol           2 SAs (one per tenant, one per direction), 1 way, 2 MSHRs with 2 overflow
                           lines, 2 packets in flight, 3 packets and 2 commands per run, 1
                           old-context entry, sequence state modulo 2, leases of 2 numbers with
                           up to 2 lease writes of one SA in flight
Pipeline                   1 SA plus foreign traffic, 3 commit tags, 1-bit generation, 2 lanes,
                           4 packets and 2 foreign packets per run, sequence numbers 1 to 3,
                           2-bit replay window
=========================  ========================================================================

The run times below were measured by ``make model`` on an 8-thread host that other jobs were using at the same
time. rumur uses every hardware thread of the host on which the verifier was generated.

=========================  ==============  ============  ========
Model                      States          Time          Result
=========================  ==============  ============  ========
Context protocol           818,697         66 s          pass
Pipeline                   469,530         206 s         pass
=========================  ==============  ============  ========

With four packets per run the context model reaches 16.2 million states in 131 s, and with three packets in flight
it ran past five minutes, so it was cut down to the sizes above. Before the lease was added it checked 3 commands
per run in 9,028,338 states. With the lease, 3 commands ran past five minutes on a shared host, so the model now
checks 2 commands per run. That covers SA_ADD followed by each other command, and a fill of the SA before SA_ADD,
but no run with three commands, such as SA_ADD, SA_DELETE and SA_ADD again. Rumur's liveness check did not finish within five
minutes at any useful size, which is why the context model uses budgets and stuck-state detection instead.

Every invariant and assertion was shown to fail by a temporary break of the model, which was then removed. The
breaks and the property that caught each one are listed with the test cases below.

What the models leave out
-------------------------

The context model numbers a packet in the step that dispatches it, so it leaves out the packets picked ahead of
the decision stage and the margin of 10 numbers that covers them (``lease_end_full_rate`` checks that margin), the
lease write queue and its room, lease write errors, and the value a lease write stores, because a lease of two
numbers leaves the sequence state modulo 2 as it was. It also leaves out reset and the context-table epoch, the
per-tenant
MSHR and occupancy caps (a lookup that finds no MSHR stalls, which stands for the pending list), victim choice,
lifetimes, statistics, TENANT_SET and STATS_READ, SPI cuckoo moves and the latency of the cache pipeline (each
rule is one atomic step). A command that fails the ownership check changes nothing and is not modelled.
AXI IDs are not modelled: every SA has its own request and response slots, and memory serves them in any order.

The pipeline model updates the sequence table and the window table in the cycle that uses them. Their RAM read
latency and the port arbitration of the single-port window array are left out, so the RTL must forward the value
written by a dispatch or commit to the next dispatch or commit of the same SA. ESN inference and wrap, lifetime
checks, pad errors, lane queues deeper than one packet, the IPv6 UDP packets that never cut through, and the
chains of other SAs are also left out. Inbound release to host egress is taken to happen at commit.

Rules the specification must state
----------------------------------

The models fix the following rules. Each must appear in the interface specification.

#. A lookup compares the SA with the tags of the overflow lines as well as the ways of its set, so one SA never
   has two lines.
#. An MSHR whose overflow line is still occupied accepts a miss only if the miss gets a free way.
#. A miss on an SA whose write-back is in flight issues its read only after the write response arrives.
#. A lock request for an SA with a fill in flight joins that MSHR. When the fill completes, the packets parked
   before the lock are released first, and only then is the line locked and granted.
#. Packets that meet a locked line park on the command's MSHR and are looked up again at unlock. They get the
   new version, or are dropped if the SA was deleted or was never installed.
#. A lookup or a fill that finds an invalid or deleted record drops its packets at once (SA invalid or deleted)
   and pins nothing, so SA_ADD never meets a line pinned under an invalid record.
#. A packet has passed lookup when it hits, parks on an MSHR or is dropped at lookup. A packet held on its
   tenant's pending list has not passed lookup.
#. Commands execute one at a time in ring order. SA_UPDATE frees its old-context entry when the old-version count
   reaches zero and completes after that, so at most one entry is live.
#. SA_DELETE completes after the write response of the invalid record. FLUSH waits for the tenant's fills in flight
   before it frees the tenant's lines, and completes after their write responses.
#. A line is evicted only with a pin count of zero and no lock, and at most one write-back per SA is in flight.
#. An outbound tag holds two sticky bits, predecessor done (for release) and predecessor committed (for commit).
   Commit of an outbound tag needs both, so commits follow chain order in both directions.
#. A commit clears the SA's tail reference when the tail names the committing tag. The generation compare alone is
   not enough, because a generation of any width wraps while an SA is idle.
#. An outbound tag records that it is done for its successor. A dispatch that links behind a live tag that is
   already done starts with its predecessor done, and a done event in the same cycle as the link is bypassed like a
   commit.
#. An outbound tag is done for its successor only when it is released and its egress has started sending it or
   its output is fully written. Fully written packets are sent in release order.
#. A non-ESN SA whose sequence number is exhausted drops the packet at dispatch without using a number and expires,
   so the numbers on the wire stay gapless.
#. A slot issues no number until its last open lease write is answered. A fill of a record not yet added writes a
   lease too, so SA_ADD right after it leaves two writes of one slot open.
#. The packets of a fill or SA_ADD whose lease write is open, and every later hit of the SA, wait on a hold and join
   their queue at the answer. FLUSH waits for them, and a line is not evicted past an open lease write.
#. A renewal is written once half a lease or less is left, and at the lease end only the SA's tenant queue waits
   for the answer.

Test cases from the models
--------------------------

The first two cases are protocol holes that the pipeline model found while it was written from the architecture.
The others are rules without which a temporary break of a model failed. Each row is a directed test for the unit
testbench named in the first column, and the expected outcome is what the testbench checks.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Unit
     - Stimulus
     - Expected outcome
   * - Commit
     - Outbound SA. P1 and P2 are dispatched back to back on two lanes. P1 writes its first cell and starts cut-through
       on an idle egress. P2's lane finishes before P1's lane.
     - P2 leaves after P1, and P2 commits after P1 (found as: P2 committed first).
   * - Commit
     - SA A commits its only packet on tag T. Packets of SA B then take T as many times as the generation field wraps,
       and the last one still holds T when a packet of A is dispatched.
     - A's packet starts with its predecessor done, and B's chain stays intact (found as: A linked behind B's tag).
   * - Commit
     - Outbound P1 starts sending in the same cycle as P2 of the same SA is dispatched and linked behind it.
     - P2 is released and commits (break: hang).
   * - Commit
     - P1 commits in the same cycle as P2 of the same SA is linked behind it, with the tag pool otherwise empty.
     - P2 commits and the SA keeps flowing (break: hang).
   * - Commit
     - Outbound P1 is released but not yet sending while P2 is fully written and egress is busy with another SA.
     - P1 leaves before P2 and sequence numbers stay gapless (break: P2 overtook P1).
   * - Sequencing
     - Two inbound packets with the same sequence number on two lanes, both with a good ICV, the second finishing first.
     - Exactly one is accepted, the other is dropped as a replay at commit (break: both accepted).
   * - Sequencing
     - Outbound non-ESN SA at its last sequence number, then two more packets.
     - The SA expires, both packets are dropped, and no number repeats or is skipped (break: a repeated number).
   * - Context cache
     - An SA sits in an overflow line with its MSHR freed, and a new packet of the SA misses in its set.
     - The packet hits the overflow line and no second line is filled (break: two lines for one SA).
   * - Context cache
     - An MSHR's overflow line is still pinned when a miss with no free way arrives at that MSHR.
     - The miss waits or takes another MSHR, and the pinned line is kept (break: lane read a line that was replaced).
   * - Context cache
     - A dirty line is evicted and a packet of the same SA misses before the write response.
     - The fill returns the written-back record (break: stale record).
   * - Context cache
     - SA_UPDATE is issued while a fill of the SA is in flight with packets parked on it.
     - The parked packets finish with the old key and the command completes (break: unlock of an SA not locked,
       and with late release the packets used the new key).
   * - Context cache
     - A packet of the tenant is admitted and held before lookup when SA_UPDATE or SA_DELETE is issued.
     - The packet uses the old key, or is processed normally before the delete takes effect (break: new key or no SA).
   * - Context cache
     - SA_UPDATE with three packets of the SA pinned, then a second SA_UPDATE.
     - The first update completes only after the three commit, and all three use the old key (break: count mismatch).
   * - Context cache
     - A line pinned by a queued packet is chosen as a victim.
     - It is not evicted until the packet commits (break: lane read a replaced line).
   * - Command manager
     - SA_DELETE of a dirty SA, with the write response held back by the memory model.
     - The completion is returned only after the write response (break: completion with a valid record in memory).
   * - Sequencing
     - An outbound slot is filled from a record not yet added, then by SA_ADD, with both lease writes open, and the
       first write is answered.
     - No number is issued and no answer reaches dispatch until the second write is answered
       (``seq_lease_two_fills``; break: number issued before the lease of the newest fill or SA_ADD was answered).
   * - Scheduler
     - A fill's lease write is answered after 2,000 cycles, while later packets of the SA hit and another SA of the
       tenant and another tenant send.
     - Only the filled SA's packets wait, and they leave in order after the answer (``lease_fill_hold``; break:
       queued packet of an SA whose fill lease is open).
   * - Scheduler
     - An SA at full rate runs through a lease of 64 numbers while its renewal waits 2,000 cycles.
     - Its packets wait beside the queue, another tenant keeps its pace and no number passes the acknowledged lease
       (``lease_end_full_rate``; break: number past the acknowledged lease).
