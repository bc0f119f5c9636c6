Design review
=============

The architecture was checked against concrete failing cases before design
work started: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets. Every row of the first table was
shown with its failing case and has been fixed in the architecture and in the interface
specification. DR-12 to DR-17 cover cases that needed a rule to be chosen
before the fix could be written. DR-18 onward were found by the Murphi models
of the context protocol and the dispatch-to-commit pipeline, either as a
counterexample while a model was written or as a rule without which the model
failed.

Severity H means data corruption, loss, a security hole, a deadlock or a missed
requirement. Severity M means a real defect with a workaround. A test marked
planned does not exist yet. ``make model`` has been run and both models pass,
which covers DR-09 and DR-18 onward at the model sizes. The tests named in the
last column were run with ``make test`` and pass, except where a row says
failing.

.. csv-table::
   :header: Id, Failing case, Sev, Fix, Covered by
   :widths: 6, 38, 5, 33, 18

   DR-01,"An inbound peer sends random IVs. A lane that builds the nonce from the sequence number gets every keystream block and the tag wrong, so all such traffic fails ICV.",H,"The parser extracts the IV, and the inbound nonce is the salt and the packet IV. Only outbound takes the IV from the sequence number.","``top_smoke_inbound`` and ``esp_in_all`` (peer IVs random), passing"
   DR-02,"A 1,500-byte outbound packet on an idle engine is released only when its lane is done, near cycle 157, so its first beat leaves near cycle 165 against 96.",H,"Release is split from commit. An outbound packet is released when its predecessor is done and its first output cell is written, and commit follows at lane done. The cut-through beat profile is specified.","``top_latency_1500``, passing (worst of 32 packets 91 cycles)"
   DR-03,"An outbound tunnel6 SA with UDP encapsulation needs the IPv6 UDP checksum over ciphertext and ICV, which do not exist when dispatch builds the header.",H,"IPv4 sends zero. For IPv6 the framer sums the UDP payload, holds the first page and patches it last, and such packets never cut through. Inbound nonzero checksums are checked at ingress.","``esp_out_all`` and ``esp_in_all`` (checksums from scapy), ``parser_mix`` and ``top_parser_edges`` (inbound check), passing"
   DR-04,"At 64 B outbound with inbound traffic every single-cell packet lands in bank 0 or 2, needing 1.03 accesses per cycle from banks that give 1.0 while banks 1 and 3 idle.",H,"Page bit 1 selects which bank of the pair holds the first cell, spreading first cells over all four banks and both phases.","``buf_first_cell_spread``, passing"
   DR-05,"At 128 B both ways the single-port sequence and window array needs 1.0 to 1.23 accesses per cycle, and the lifetime and descriptor arrays also exceed one access per port.",H,"Outbound sequence numbers in their own 1R1W array, inbound windows alone in the single-port array (0.6 per cycle), limits in the crypto context, lifetime counters and statistics in separate 1R1W arrays, queue links apart from descriptors.","``seq_access_counts`` (window and sequence counts), passing. A top-level budget check of ``ACCESS_COUNT`` is planned"
   DR-06,"Back-to-back dispatches on one SA run a 64-bit add, a 64-bit compare and a select in one loop, about 2.6 ns against 2.35 ns.",H,"The count is compared with the limit minus the length formed a stage earlier, so the loop is one add and a select.","``make synth-units``: ``mcx_sched`` meets 2,353 ps at the slow corner"
   DR-07,A tenant at its occupancy cap missing on every packet takes other tenants' lines and breaks their 256-cycle p99 bound. Eight SAs that keep every way of one set pinned starve a ninth tenant's miss and block an SA_ADD and with it the command ring.,H,"One overflow line per MSHR. A miss takes an invalid way, its own LRU unpinned way, another tenant's cold line while below its cap, or else its overflow line. It never waits for a way.","``cache_pinned_set_add``, ``top_isolation_thrash`` and ``top_isolation_thrash_in``, passing. ``top_isolation_miss_storm`` and ``top_isolation_miss_storm_deep`` (four thrashers with dirty victims), passing"
   DR-08,"SA_UPDATE with 40 packets queued, 2 parked on a miss and 3 in lanes swaps at dispatch, sends 42 with the new key and completes while they are inside. A delete then re-add lets a packet on the pending list use the new SA.",H,"Version stamped at lookup, old crypto fields in a four-entry old-context table, the pin count at the swap as the old count. Completion waits for the old count to reach zero.","``cmd_hitless`` and ``cache_update_drain``, passing. ``top_rekey_three_lanes``, ``top_delete_inflight`` and ``top_inbound_commands_lanes``, passing"
   DR-09,"P1 commits and frees tag 17, P3 of the same SA takes tag 17 while P2 still names 17 as predecessor, and P2 and P3 wait on each other until every tag is held.",H,"Forward links with a successor per tag, a sticky predecessor-done bit with a same-cycle bypass, and tail references with a generation number.","``make model`` pipeline model and ``commit_tag_reuse_empty_pool``, passing"
   DR-10,"Tenant 5 sends outbound packets naming tenant 9's SA, which pins the line and consumes its sequence numbers and lifetime before the drop. Forged inbound packets with a visible SPI charge and expire the SA before failing ICV.",H,"The sideband SA index is checked against the tenant's range at classification. Dispatch runs every drop check before any state change. Inbound lifetimes are charged at commit, with the overrun bound specified.","``dispatch_drops`` (no sequence number or lifetime taken by a dropped packet) and ``classify_random`` (range checked before lookup), passing"
   DR-11,A reset with a fill outstanding on one ARID and a write-back half sent delivers the old record to a new fill on that ID and completes the old burst with new data. A reset before a lease write is accepted reissues sequence numbers.,H,The memory interconnect resets with the engine and the memory model drops outstanding transactions. No sequence number is issued from a filled line before its lease write has its response.,"``top_reset_mid_traffic`` and ``seq_lease_before_issue``, passing"
   DR-12,"P1 of an SA is released for cut-through while network egress is busy, and P2 of the same SA is released behind it. P2's output is fully written first and goes out before P1.",H,An outbound packet is done for its successor only once egress has started it or its output is fully written. Fully written packets are sent in release order.,"``commit_short_overtake``, passing"
   DR-13,An inbound window lives only in a dirty cache line when the engine is reset. A later fill reads the stale record under the same key and accepts a replay of a packet accepted before the reset.,H,``CTX_EPOCH`` register. Every record carries its epoch and a fill that finds another epoch treats the SA as invalid. The driver changes the epoch and re-adds every SA with fresh keys after reset.,"``top_reset_mid_traffic`` (epoch rule) and ``cache_wrong_epoch``, passing"
   DR-14,"An inbound packet sealed with the old key is admitted but not yet looked up when SA_UPDATE swaps the context. It looks up after the swap, fails ICV, and the completion can return before it commits.",H,"Admitted and looked-up counts per tenant and direction. The command waits until the looked-up count reaches the admitted count taken at its start, then swaps or deletes.","``cmd_hitless`` (snapshot wait before the swap), passing"
   DR-15,"With one DRR pointer over all 128 queues, a direction closed by its in-flight limit makes the pointer pass its queues or stall on them, so weighted shares drift past one quantum plus 9,216 bytes.",H,"Separate DRR pointer and current-queue state per direction, frozen while the direction is closed. A two-way round robin between directions takes the dispatch slot.","``drr_two_way_congested``, passing. ``top_fairness_two_way`` (both directions at once, default minimums), failing: tenants of 9,216-byte frames fall short of their share by up to 75,396 bytes because their queues run dry. ``top_fairness_two_way_held`` (minimums by frame size), failing: tenants of weight 8 fall short by up to 127,296 bytes. ``top_fairness_two_way_sized`` (minimums by the sizing rule), failing inbound only: tenant 7 short by 34,855 bytes, because both directions draw on one minimum"
   DR-16,"A tenant at its occupancy cap still takes invalid ways and fills all 8 ways of a set, so it exceeds its cap and another tenant's SA in that set lives in overflow lines.",H,"The occupancy cap is checked before an invalid way is taken, and ``SET_WAY_LIMIT`` (default 4) bounds a tenant's ways per set.","``cache_occupancy_cap`` and ``cache_set_way_limit``, passing"
   DR-17,"The engine is reset while a 9,216-byte frame is arriving. After reset the port takes the rest of the frame as a new one and parses payload as headers. A sender that abandons a frame merges it with the next.",H,"Every stream carries ``tuser.sof``. After reset an ingress port discards beats until ``sof``, and ``sof`` inside an open frame ends it as malformed.","``parser_abort_reset``, ``top_reset_mid_traffic`` and ``top_reset_open_frames``, passing"
   DR-18,"An SA sits in an overflow line whose MSHR has been freed. A new packet of the SA misses in its set and a second line is filled, so two lines of one SA hold different windows.",H,"A lookup also compares the tags of the overflow lines, so one SA never has two lines.","``make model``, passing"
   DR-19,"A miss with no free way takes an MSHR whose overflow line is still pinned and refills that line, so a lane reads a replaced context.",H,An MSHR whose overflow line is occupied takes a miss only if the miss gets a way. Otherwise the miss waits as at the MSHR cap.,"``make model``, passing"
   DR-20,"SA_UPDATE locks an SA whose fill is in flight with packets parked on it. The fill completes into a line that was never locked, the unlock finds no lock, and with a late release the parked packets use the new key.",H,"A lock during a fill joins that MSHR. At fill the parked packets are released first, then the line is locked and granted.","``make model``, passing"
   DR-21,Packets that met the line locked by an SA_DELETE or a failed SA_ADD are released at unlock with the context they parked on.,H,"Packets parked on a lock are looked up again at unlock and take the new version, or are dropped as SA invalid. Packets parked during SA_UPDATE may finish with either version.","``make model``, passing"
   DR-22,"Packets of an SA not yet added miss, fill from the invalid record and pin the line. SA_ADD then installs into a line that those packets still hold.",H,A lookup or fill that finds an invalid or deleted record drops its packets at once and pins nothing.,"``make model``, passing"
   DR-23,"A packet held on its tenant's pending list is counted as looked up. SA_UPDATE swaps before the packet's lookup, and the packet uses the new key or finds no SA.",H,"A packet has passed lookup only when it hits, parks on an MSHR or is dropped at lookup. A packet on the pending list has not.","``make model``, passing"
   DR-24,"A second SA_UPDATE of one SA starts while old-version packets of the first are pinned, and the two old-version counts are mixed.",H,Commands run one at a time. SA_UPDATE frees its old-context entry when the old count reaches zero and completes after that.,"``make model``, passing"
   DR-25,"SA_DELETE of a dirty SA completes before the write response of the invalid record, and the driver re-adds the index while memory still holds the valid record. FLUSH frees a line whose fill is still in flight.",H,SA_DELETE completes after the write response. FLUSH waits for the tenant's fills in flight and completes after its write responses.,"``make model`` and ``top_flush_two_way`` (FLUSH with packets queued both ways), passing"
   DR-26,"Outbound P1 starts cut-through on an idle egress and P2 of the same SA finishes its lane first. P2 commits before P1, so statistics and page release run out of order.",H,An outbound tag holds predecessor done (for release) and predecessor committed (for commit). Commit needs both.,"``make model``, the commit proof of ``make formal`` (``a_commit_in_order``), and ``commit_random`` and ``commit_short_overtake``, which check that each SA's counter updates come in dispatch order, passing"
   DR-27,"SA A commits its last packet on tag T. Tag T is reused by SA B until its generation wraps, and A's next packet is linked behind B's tag.",H,A commit clears the SA's tail reference when the tail names the committing tag. The generation compare alone is not enough.,"``make model``, passing"
   DR-28,Outbound P1 starts on egress in the cycle in which P2 of the same SA is linked behind it. P2 never sees P1's done event and the SA hangs.,H,"A tag records that it is done. A dispatch that links behind a done tag starts with its predecessor done, and a done event in the link cycle is bypassed.","``make model``, passing"

Review of the parking miss path and the memory-error rules
----------------------------------------------------------

The miss path that parks a miss short of write-back entries and the rules for
host memory errors were reviewed in the same way before their tests were
final. Rows marked open are listed in ``known_issues.rst`` and are not fixed.

.. csv-table::
   :header: Id, Failing case, Sev, Fix, Covered by
   :widths: 6, 38, 5, 33, 18

   DR-29,"Tenant T has an MSHR cap of 1 and pending packets P1 (SA a) and P2 (SA b). A retry pass sends both. P1 takes the MSHR, P4 of SA b joins the list, and P2 parks again behind P4, so SA b leaves out of order. The hitless count can also pass P2 while it waits.",H,"A retry sends only the head packet of a pending list, and the cache asks for the next only after its decision, so a retried packet never parks again.","``pending_retry_cap``, passing"
   DR-30,"Tenant 9 parks a miss for want of MSHRs and its next packet hits. One row of the interface lets the hit go, another makes it wait.",M,The parked tenant's own later packets join its list. Other tenants go on.,"``cache_miss_storm``, passing"
   DR-31,"Every overflow line is held by an unpinned dirty SA. If a release needs a free overflow-line MSHR, nothing ever frees one and retries and commands stop.",H,An overflow release needs only a write-back entry and enters ahead of retries.,"``cache_miss_storm``, passing"
   DR-32,"FLUSH of a tenant with 512 dirty ways keeps the write-back entries below five for about 15,000 cycles, so every other tenant's dirty misses park.",H,FLUSH and delete write-backs keep to the new-miss threshold and at most eight are in flight.,"``cache_flush_isolation``, passing"
   DR-33,"At a write latency of 4,000 cycles new misses need 65 entries, but they may use only 60 of the 64.",M,"The architecture states the supported write latency (about 3,700 cycles).",Arithmetic in ``architecture.rst``
   DR-34,"An inbound SA's write-back fails and its line is freed. A replayed packet misses, the fill reads the older window and the replay is accepted. A failed SA_DELETE write-back leaves a valid record, so a later packet revives the SA.",H,"The failed write-back blocks the SA index. A miss of a blocked SA is dropped with no fill, a fill that waited on the failed write-back is discarded, and SA_UPDATE and STATS_READ fail until SA_DELETE and SA_ADD.","``cache_blocked_miss``, ``cache_blocked_inflight``, ``cache_blocked_commands``, ``cache_blocked_reset``, passing"
   DR-35,"An SA expires on a lease error and then SA_UPDATE clears its expiry. The sequence number meets the frozen lease end with no write in flight and dispatch stops for good.",H,"An expiry on a lease error is kept in the record (flags bit 6), so it outlasts SA_UPDATE, eviction and fill.","``life_lease_expire``, ``cache_lease_expired_kept``, ``seq_lease_expired_fill``, passing"
   DR-36,"The lease write of SA_ADD fails, or an idle line is evicted while its renewal is outstanding. The outcome is not stated.",M,"SA_ADD completes and the SA expires hard with a ``MEM_ERROR`` event. A write-back's sequencing read waits for the renewal's response, and its statistics read follows the sequencing answer.","``seq_lease_error_fill``, ``seq_lease_error_renew``, ``cache_wb_after_renewal_error``, passing"
   DR-37,"A fill fails while a command waits on it and packets have parked behind the command's lock. Whether they are dropped or refilled is not stated.",M,They are dropped under ``SA_INVALID`` at unlock. FLUSH never waits on a fill.,"``cache_fill_error_command``, passing"
   DR-38,"A failed event write advances ``EVT_PROD``, so the driver reads last lap's record in that slot as a new event, and the event is lost uncounted.",H,"``EVT_PROD`` stops short of the slot and the event is counted in ``EVENTS_LOST``. The slot is written again with an ``EVENTS_LOST`` record, and the records issued behind it are kept.","``evt_mem_errors``, ``evt_fail_one``, ``evt_fail_stuck``, ``top_mem_error_events``, passing"
   DR-39,"A fill's lease write takes up to 2,000 cycles and the filled packet waits for it at dispatch, which holds every queue. On that design ``make test TESTS=top_isolation_lease_stall`` measured a largest loss of 7.52 % and a p99 rise of 2,691 cycles, and ``make test TESTS=top_isolation_lease_end`` 10.22 % and 3,366 cycles.",H,"A filled outbound SA's packets, and later hits on it, wait on a hold list beside their queue until the SA's last open lease write is answered. A packet that meets its lease end, or comes within 10 numbers of it while its renewal is open, parks with the later packets of its SA on a lease-end hold of its own and leaves the decision stage, so only that SA waits (DR-46).","``lease_fill_hold``, ``lease_end_full_rate``, ``seq_lease_two_fills``, ``lease_hold_empty_splice``, ``top_isolation_lease_stall`` (0.00 %, 15 cycles) and ``top_isolation_lease_end`` (0.05 %, 82 cycles), passing"
   DR-40,"A thrasher holds most overflow lines, and the record path serves fills first in, first out across tenants.",M,"A tenant's overflow lines count against its MSHR cap. A new miss into an overflow line parks while its tenant holds that many, and its pending list is retried only below that count. The record path stays first in, first out, because a fill waits for at most c records of a tenant with MSHR cap c, 25c cycles, which is within the 256-cycle latency limit for caps up to 10. Larger caps are a known issue.","``cache_overflow_cap``, ``cache_overflow_shared``, ``top_isolation_overflow`` (0.47 %, 44 cycles) and ``top_isolation_overflow_held`` (0.47 %, 45 cycles), passing"

Review of the ChaCha20-Poly1305 lanes and the lease write queue
---------------------------------------------------------------

The addition of ChaCha20-Poly1305 to the lanes was reviewed in the same way
before its RTL was written. DR-46 was found by reasoning on the release 1.0
lease path and DR-47 by the cut-through test of the MAC FIFO model. The
figures are those of ``make test`` with the test named.

.. csv-table::
   :header: Id, Failing case, Sev, Fix, Covered by
   :widths: 6, 38, 5, 33, 18

   DR-41,"128-byte ChaCha20-Poly1305 frames both ways: a job holds one of the lane's four key slots from job start to its tag, about 67 cycles at the ChaCha20 depth, so six lanes reach 0.36 of the 0.40 jobs per cycle needed. An AES job four places behind a ChaCha20 job also waits at the lane input.",H,"The ChaCha20 core has eight key slots of its own, each freed when its job's last block has entered the generator. The AES slots keep their rule, and a ChaCha20 job never holds or loads one.","``lane_chacha_core_burst``, ``lane_suites_orders``, ``top_throughput_chacha_128`` (104.53 and 104.22 Gb/s), ``top_throughput_chacha_one_sa_128`` and ``top_throughput_mixed_suites``, passing"
   DR-42,"A 9,216-byte outbound ChaCha20 frame sent cut-through: 32 keystream credits against a 44-cycle generator round trip give about 11.7 bytes per cycle and the MAC FIFO runs dry. Back-to-back 594-byte jobs wait for block 0 behind the previous job's keystream.",H,"A keystream buffer of 96 entries of 16 bytes with its own credits, and block 0 of a job issued when the job enters the lane, ahead of the payload of the jobs before it. A lane streams 16 bytes per cycle in either suite.","``lane_chacha_core_jumbo`` (16.00 bytes per cycle), ``top_cut_through_9216_chacha`` (no underrun, least margin 892.5 bytes) and ``top_throughput_chacha_imix`` (104.58 and 104.65 Gb/s), passing"
   DR-43,"64-byte outbound and 128-byte both ways: a power unit with two power sets and a smaller multiplier needs about 16 cycles per job for r^2 to r^4.",M,"Four accumulators over r^4, and a power unit with a full-size multiplier taking one product per cycle and three power sets, up to two jobs ahead.","``lane_poly1305_stream`` (one block per cycle for jobs of 5 blocks and more), ``top_throughput_chacha_64_out`` (99.82 Gb/s) and ``top_throughput_chacha_128``, passing"
   DR-44,"Two add-xor-rotate steps in one generator stage are two 1.1 ns carry chains in series, 2,200 ps of the 2,353 ps clock.",M,"The stage was synthesized first. Two steps a stage meet the clock, so the generator has 20 stages that each block passes twice, 42 cycles from request to keystream.","``make synth-units SYNTH_TOPS=mcx_gcm_lane`` (met, worst path in a generator stage), ``make synth`` (the engine meets with 3.7 ps to spare) and the layout of ``mcx_chacha_stage`` in ``make pnr`` (155.4 ps of setup slack at the slow corner)"
   DR-45,"The latency target names no suite. A ChaCha20-Poly1305 SA's first output beat leaves about 116 to 122 cycles after the first input beat, because the first keystream follows the job by about 41 cycles against 18 for AES.",M,"The target applies to both suites. The parser result comes 4 cycles sooner and release and egress take 3 cycles fewer, for both suites. The remaining miss is listed in ``known_issues.rst``.","``top_latency_1500_chacha``, failing (worst of 32 packets 118 cycles, ``top_latency_1500``: 91 cycles, passing)"
   DR-46,"A tenant whose 64-byte outbound packets all miss keeps the 16-entry lease write queue full while lease writes take 2,000 cycles. Another tenant's renewal, tried only at a read of its SA, never finds room, its SA reaches the lease end, and the dispatch decision stage holds every queue until host memory answers. On release 1.0 ``top_isolation_lease_queue`` measured a largest loss of 59.1 % and a p99 rise of 5,225 cycles, and with ``SEQ_LEASE`` 16 88.6 % and 8,803 cycles. While one renewal was unanswered every outbound SA of its tenant waited.",H,"A renewal that finds no room waits in a list ahead of the queue and takes every freed place before any fill, and fill leases keep to nine free places, so seven stay for renewals. A packet at its lease end parks with its SA's later packets on one of 32 lease-end holds and leaves the decision stage. The decision stage waits only when every hold is taken (``known_issues.rst``).","``seq_lease_renewal_first``, ``lease_end_two_sas``, ``lease_end_random``, ``top_isolation_lease_queue`` (0.05 %, 13 cycles) and ``top_isolation_lease_queue_16`` (0.49 %, 34 cycles), passing"
   DR-47,"A 9,270-byte outbound frame leaves cut-through into a MAC FIFO that starts at the 4,300 bytes that the interface specification gave. The last beat carries the ICV and follows the beat before it by 17 cycles for AES-256-GCM and about 30 for ChaCha20-Poly1305, so the FIFO runs dry at the end of every such frame.",H,"The specification states the tail of up to 48 cycles before the last beat and a start threshold of 46 % of the frame plus 770 bytes, 5,000 bytes for the largest frame.","``top_cut_through_9216`` (least margin 1,146.8 bytes) and ``top_cut_through_9216_chacha`` (863.1 bytes), passing"

Review of SAs shared by overlapping tenant ranges
-------------------------------------------------

The change that names each line by its record's tenant and keeps one MSHR list
for each SA, tenant and direction was reviewed in the same way before it was
merged. Rows without a fix are in ``doc/known_issues.rst``.

.. csv-table::
   :header: Id, Failing case, Sev, Fix, Covered by
   :widths: 6, 38, 5, 33, 18

   DR-48,"A stream of another tenant's packets, or of the owner's packets in the other direction, meets a leader that ends with followers. Each new packet allocates a new follower, so the leader never ends, and a command lock on the SA, and with it the command ring, waits for ever.",H,"No follower is allocated beside an ending leader. A packet without a list of its own is judged against the line, whose tag is final by then.","``cache_ending_leader_stream``, passing"
   DR-49,"SA_UPDATE of an inbound SA: the command's lock takes the outbound direction, so the owner's inbound packets wait on a follower, which the count of packets that still need the old context leaves out. The old context is freed under them.",H,"The count takes the lists of both directions of the command's tenant.","``cache_update_inbound_followers``, passing"
   DR-50,"Another tenant's fill of an uncached outbound SA loads the owner's record and writes a lease. Its line stays clean, and the eviction writes nothing back, so each round skips a lease of sequence numbers of the owner's SA.",H,A fill that writes a lease leaves its line dirty.,"``cache_foreign_fill_no_seq_gap``, passing"
   DR-51,"Another tenant's commands and packets on an SA held in an overflow line: the unlock drops their list but keeps the line, and nothing asks for its release, so overflow lines leak until commands and retries stop.",H,"An unlock, a leader's end and the last follower ask for the release of an overflow line whenever their splice pins nothing.","``cache_overflow_foreign_commands``, passing (the leak was not reproduced before the fix)"
   DR-52,"A command lock joins a leader that ends after a failed fill. The lock is handed over with no usable record, so the command sees no SA and SA_ADD could install over a live SA.",M,"A lock is not taken while its SA has an ending leader or a fill or unlock of its SA is in the read or decision stage.","``cache_lock_waits_ending_leader``, passing"
   DR-53,"A tenant fills lines of SAs that another tenant owns. The lines are charged to the owner, so the tenant that brings them in stays below its occupancy cap and the owner goes over its own.",M,None. The owner's misses then take its own least recently used ways.,Known issue
   DR-54,"A leader keeps its entry after splicing at its fill, and a later splice at its end uses the old count, pinning its line for ever.",M,Every splice that leaves its entry valid clears the count.,"``cache_shared_sa_stress``, passing"
   DR-55,"A fill with followers fails on a blocked SA. The line is freed under the leader's lock, another miss takes the way, and the leader's end then changes that line.",M,"A fill with followers keeps its line, locked and without a usable record, until the leader's end frees it.","``cache_follow_fill_error``, ``cache_follow_invalid_record``, passing"
   DR-56,"FLUSH sweeps every set once. A line that another tenant's fill brings in for the flushed tenant behind the sweep, or a line locked by an ending leader, stays cached.",L,None.,Known issue
