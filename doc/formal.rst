Formal proofs
=============

Three properties that simulation reaches least easily are proved with
SymbiYosys at small sizes: per-SA order in commit, DRR progress within a bound,
and conservation of buffer pages and quota. A fourth job proves the split
lease-end test of the dispatch decision equal to a full subtraction. Each job reads the unit's own RTL
through Yosys's slang front end and drives every input of the unit from free
variables, so a proof covers every input sequence the stated assumptions allow.
Every job starts in reset and may assert reset again at any cycle.

Run all of them with ``make formal``. The script ``scripts/formal.sh`` runs
each job's proof and its covers into ``build/formal/`` and prints one line per
run. A run that ends undecided, times out or leaves a cover unreached fails
the target, and so does a missing tool.

Each proof property is written in the harness as an immediate assertion,
because the front end takes no implications. The same property is also written
as a concurrent assertion in a bound checker under ``rtl/chk/``, at full size,
and the unit tests run it in the simulator.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 20 22 18 14 26

   * - Job
     - Sizes
     - Engine
     - Result
     - Run time (proof, covers)
   * - ``formal/mcx_buf.sby``
     - 4 tenants, 16 pages, 2 requesters
     - smtbmc bitwuzla, k-induction of length 2
     - unbounded
     - 0.5 to 2 min, 2 to 3.5 min
   * - ``formal/mcx_drr.sby``
     - 4 tenants, bound 28 slots
     - abc pdr
     - unbounded
     - 1.5 to 2 min, 2 to 3.5 min
   * - ``formal/mcx_commit.sby``
     - 4 tags, 2 SA chains, finish depth 2
     - abc bmc3
     - bounded, depth 14
     - 3.5 min, 0.3 min of processor time on a shared machine
   * - ``formal/mcx_lease_near.sby``
     - full width, 64-bit numbers
     - smtbmc bitwuzla, k-induction of length 1
     - unbounded
     - under 1 s, under 1 s

Each run uses one core. The lower times were measured with the machine
otherwise idle and the upper ones with five runs in parallel.

Buffer pages and quota
----------------------

The harness ``mcx_buf_formal`` connects ``mcx_admission`` and
``mcx_free_list`` as ``mcx_buf`` does, with the release port of admission and
the splice port of the free list driven by the same release. The parameters
``TENANT_COUNT`` and ``PAGE_TOTAL`` are set to 4 and 16. The page counters keep
their full width.

The environment may request, configure tenants and change the reserves at any
cycle. A release returns only pages charged to its own tenant and direction,
and a link RAM read returns any page, because the counts never depend on page
numbers.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Meaning
   * - ``a_pages_conserved``
     - Charged pages of every tenant and direction plus free pages equal the
       total.
   * - ``a_grant_within_quota``
     - A page is granted only to a tenant below its quota.
   * - ``a_charged_within_quota``
     - No tenant holds more than its quota, except after a configuration that
       lowered the quota below its use, until the use falls back within it.
   * - ``a_total_is_sum``
     - A tenant's total equals the sum of its two directions.
   * - ``a_min_never_denied``
     - A request is refused only if the tenant is at its quota or has reached
       its minimum for the direction, which is the whole minimum for both
       directions together when ``buf_min_split`` is clear and the direction's
       half when it is set.
   * - ``a_grant_within_claim``
     - A split tenant gets a page above a direction's half only while its
       claim (each direction counted as the larger of its pages and its half)
       is below the quota.
   * - ``a_claim_within_quota``
     - No split tenant's claim exceeds its quota, except after a
       configuration, until the claim falls back within it. A backlog in one
       direction therefore always leaves the other direction's half inside the
       quota.

``a_free_counted``, ``a_fresh_in_range``, ``a_prefetch_in_range``,
``a_part_is_half_out`` and ``a_part_is_half_in`` are helpers that make the
induction close. They state that the free count is the sum of unused, listed
and prefetched pages, that neither the fresh counter nor the prefetch FIFO
passes its size, and that the registered halves match the minimum.

The covers reach a full buffer (``c_all_charged``, step 18), a page recycled
through the list (``c_recycled``, step 17), a request refused at quota
(``c_at_quota``), a tenant at its quota (``c_full_quota``), an inbound page
granted to a split tenant within its half while its outbound pages above
their half have taken the rest of the quota (``c_half_kept``), and an outbound
page granted to a shared tenant beyond its outbound half with no inbound pages
held (``c_shared_taken``).

In simulation, ``a_pages_conserved`` is in ``mcx_buf_chk`` and the quota
properties are in ``mcx_buf_admission_chk``.

``a_above_min_exact`` states that the running count of pages above the
minimums, which sizes the shared pool, equals the sum over every tenant under
its own rule. It runs in ``mcx_buf_admission_chk`` only. In the proof job the
induction step did not finish within 13 minutes, with or without helpers that
bound each direction's count by the buffer size, while the job without it
proves in under 2 minutes. The directed test ``buf_half_split`` changes
``buf_min_split`` while pages are held, and the property is checked on every
cycle of every test that binds the checker.

DRR progress
------------

The harness ``mcx_drr_formal`` drives one ``mcx_drr_dir`` with
``TENANT_COUNT`` set to 4. Eligibility and the open state of the direction are
free at every cycle. The direction is granted whenever it serves and is
offered the dispatch slot, which is also free. The sizes are:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Quantity
     - Value
   * - Tenants
     - 4
   * - Weight
     - 0 to 2 (0 acts as 1)
   * - Quantum
     - 16 bytes
   * - Packet length
     - 8 to 16 bytes

``a_progress`` counts, per queue, the cycles in which the queue is eligible,
its direction is open and the slot is offered, and clears the count when the
queue is granted or stops being eligible. The count never exceeds 28.

The bound is one leaving cycle, then a visit to each of the three other
queues, then three cycles to load the waiting queue. A visit takes three cycles
to select and load, at most four grants (a credit of 32 bytes over packets of
at least 8 bytes) and one leaving cycle, so 1 + 3 x 8 + 3 = 28. The bound holds
only while every weight times the quantum is at least the longest packet,
because a queue whose debt exceeds its credit is passed over for a round. The
cover ``c_bound_reached`` reaches a count of exactly 28 at step 33, so the bound
is tight. ``c_debt_carried`` reaches a visit that starts with a debt.

In ``mcx_drr`` the slot is offered to a direction when dispatch has room and
the other direction is not granted. The simulator runs the same count as
``a_progress_offered`` in ``mcx_drr_chk``, against the full-size bound of
``PROGRESS_BOUND``, which ``a_progress`` already checks over every allowed
cycle.

Lease-end test
--------------

The decision stage opens a lease-end hold when *E* - *n* <= 10, where *E* is
the end of the acknowledged lease and *n* the number being issued, both 64 bits
wide. ``mcx_dispatch_lease_near`` splits the test at bit 4 so that no borrow runs
along the 64 bits in the cycle of the sequence read. The harness
``mcx_lease_near_formal`` drives both inputs from free variables and compares
the module's answer with ``(E - n) mod 2^64 <= 10`` (``a_near_is_subtraction``).
The module has no state, so a proof of one step covers every input pair. The
covers reach a near end whose low part borrows (``c_near_borrow``), one where
the high part of *n* is all ones and that of *E* wraps to zero
(``c_near_wrap``), and a far end one high step above *n* (``c_far_one_high``).

In simulation, the same property is in ``mcx_sched_lease_near_chk``, bound to
``mcx_dispatch_decide`` for every outbound packet in the decision stage.

Commit order
------------

The harness ``mcx_commit_formal`` drives ``mcx_commit`` with ``TAG_COUNT``
set to 4, ``CHAIN_COUNT`` set to 2 and ``FINISH_DEPTH`` set to 2. Every
dispatch names an SA chain (slot 0 or 1). Two lanes return results and
progress for any tag at any cycle. The intake takes one result a cycle, so two
lanes already give every order of results it can deliver. The egress ports
accept, start and report packets at any cycle.

The job makes three nets free at every cycle: the decision record read back
for commit (``commit_data``), the lane verdict read back with it
(``result_data``) and the room in the finish queue (``finish_ready``). Order
is therefore proved whatever those records hold and however the finish queue
drains.

The checker ``mcx_commit_formal_chk`` is bound to ``mcx_commit``. It numbers
each dispatch within its chain and counts retirements and commits per chain.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Meaning
   * - ``a_commit_order``
     - A tag retires, when its release is staged or taken, by egress start or
       at commit, only with the number its chain had retired when it was
       dispatched.
   * - ``a_retire_once``
     - A tag retires at most once per dispatch.
   * - ``a_commit_in_order``
     - A tag is staged for its commit decision only with the number of
       commits its chain had made when it was dispatched.

The counters are 3 bits wide and wrap. That is exact because a chain holds at
most four tags.

The covers reach a retirement from each of the four sources, a commit, a later packet
done before its predecessor (``c_waits_for_predecessor``), three packets of one
chain in flight (``c_three_in_chain``) and a retired tag dispatched again
(``c_tag_reused``).

In simulation, all three properties are in ``mcx_commit_chk`` at full size,
with 32-bit counters.

What is not proved
------------------

* Commit order is proved only for the first 14 cycles after reset. abc pdr did
  not converge within 15 minutes at 4 tags, nor within 2 minutes at 2 tags,
  and k-induction needs invariants on the chain links and the tail RAM that are not
  written yet.
* Commit runs only the SA chains. The tenant chains use the same link logic
  with other chain numbers.
* DRR is proved for one direction. The two-way round robin, the token buckets
  and the in-flight limit of ``mcx_drr`` are left to simulation, as are
  weights whose credit is below the longest frame.
* The buffer proof counts pages and does not track which page is where. A page
  handed out twice is caught by ``mcx_buf_pages_chk`` in simulation only.
* Nothing is proved at full size. A k-induction of the buffer at 64 tenants and
  1,024 pages did not finish within 15 minutes.
