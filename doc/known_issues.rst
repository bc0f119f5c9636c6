Known issues
============

Every unit has RTL and its own testbench, and the units run together as
``mcx_top``. Every test in ``dv/*/tests.list`` passes except the tests
below, which are marked ``known-fail`` there. The other points are weaknesses
found in the design and checks that have not run or not met their target.
Each line gives the reason. For release 1.0 the whole list was read for data
corruption, loss of a packet outside the drop reasons of the specification
and hangs, and none of its points is one.

Top-level tests that do not pass
--------------------------------

.. csv-table::
   :header: Test, Reason
   :widths: 35, 65

   ``top_fairness_weights``, "Misses by 20,243 bytes against a bound of 17,408 (tenant 7, weight 8) and by 15,791 against 13,312 (tenant 6, weight 4). With network egress never held the engine carries all 150 Gb/s offered (154 Gb/s on the wire), so no frame is dropped, no queue backs up and DRR never acts. The deviation is the ESP growth of tenant 7's short frames on an offered mix balanced by ingress bytes. Neither egress (217 Gb/s) nor the lanes (326 Gb/s) limit this test, so it cannot build the backlog that the target assumes. ``top_fairness_weights_paced`` measures the target with egress at 100 Gb/s and passes."
   ``top_fairness_two_way``, "The test over-commits the buffer. Every tenant keeps the default minimum of 96 pages for both directions together, while the sizing rule of the interface specification asks for up to 182 (tenant 6). With both directions at 150 Gb/s offered and both egress ports at 100 Gb/s, tenant 6 (weight 4, 9,216-byte frames) falls short of its outbound share by 38,261 bytes and of its inbound share by 43,676 (bound 13,312) in the one window measured, while tenant 7 (594-byte frames) exceeds its outbound share by 63,784 bytes (bound 17,408). Admission refuses 987 outbound and 751 inbound frames under ``BUF_FULL``, and a jumbo tenant's queue runs dry whenever one of its frames is refused."
   ``top_fairness_two_way_held``, "The test over-commits the buffer for its short-frame tenants. Its minimums are set by frame size (280 pages for the tenants of 9,216-byte frames, 80 for 1,518 and 40 for 594 bytes, 920 in all), while the sizing rule of the interface specification asks for 177 pages for tenant 7 and 167 for tenant 8. In the one window measured tenant 8 (weight 8, 1,518-byte frames) falls short of its outbound share by 125,841 bytes and tenant 7 (594-byte frames) by 89,677 (bound 17,408), while tenant 6 (weight 4, 9,216-byte frames) exceeds its share by 81,471 bytes (bound 13,312). Inbound shows the same pattern (tenant 7 short by 77,778). Admission refuses 1,296 outbound and 1,018 inbound frames under ``BUF_FULL``. DRR carries the debt of a queue that empties, as specified (``drr_debt_carry``), and divides only the frames that were admitted."
   ``top_latency_1500_chacha``, "The first output beat of a 1,500-byte outbound packet on the idle engine leaves up to 118 cycles after the first input beat, against the target of 96. Over 32 packets on each of seeds 1 to 8 it took 113 to 118 cycles (``make test TESTS=top_latency_1500_chacha``), and 86 to 91 on an AES-256-GCM SA (``make test TESTS=top_latency_1500``). The difference is in the core, which takes the first payload block 45 cycles after it takes the job, against 18 cycles for AES, because the nonce exists only from dispatch and the ChaCha20 generator needs 40 cycles for the 80 add-xor-rotate steps of a block at two steps a stage. The cycle table is in ``doc/architecture.rst``."

Unit tests that do not pass
---------------------------

.. csv-table::
   :header: Test, Reason
   :widths: 35, 65

   ``lane_suites_burst``, "Runs of ChaCha20-Poly1305 jobs of 1 to 200 bytes, with no cycle between the text of one job and the next, stream at about 0.84 blocks per cycle (413 blocks in 494 cycles) against one. The Poly1305 feed of the ChaCha20 core sends the AAD block and the lengths block of each job beside its text, so a job takes its blocks plus 2 cycles of the accumulator, and the 32-entry text FIFO of the feed fills. The AES-GCM runs of the same test stream at one block per cycle, and so do ChaCha20-Poly1305 jobs of 9,216 bytes (``lane_suites_jumbo``). At the top level the framer offers text less densely, because a packet's text is shorter than the packet by its headers (and inbound by its ICV), and the lane budget allows 4 cycles a packet beside its blocks. The feed's text FIFO never filled in ``top_throughput_chacha_128``, ``top_throughput_chacha_1500`` and ``top_throughput_chacha_imix``, which carry more than 104 Gb/s each way."

Weaknesses found in the design
------------------------------

.. csv-table::
   :header: Unit, Weakness, Reason
   :widths: 15, 45, 40

   Sequencing, "Fill and SA_ADD leases take at most eight of the 16 places of the lease write queue. With lease writes answered after 2,000 cycles the engine completes at most one outbound fill about every 250 cycles, against about 130 when fills could take every place.", "Seven places are kept for renewals, one for each of the seven tenants beside the thrasher in ``top_isolation_lease_queue_16``, so that misses never delay a renewal of another SA (``seq_lease_renewal_first``: at most 9 cycles from due to written, against 3,265 when fills could take every place)."
   Scheduler, "A packet waits in the dispatch decision stage at its lease end, and holds every queue, when all 32 lease-end holds are taken by other SAs.", "There is one hold for each renewal the sequencing unit can keep in flight or waiting, and each needs two lists and its own slot compares. ``lease_end_holds_full`` (64 SAs with renewals answered after 2,500 cycles) waits 2,802 to 7,175 cycles in all for a hold, ``lease_end_random`` (32 SAs) never."
   Scheduler, "Packets of an SA that were already queued when its lease ran out reach the decision stage, are parked there and are picked again after the renewal. Each such packet takes a second dispatch slot and descriptor read and is charged to its queue's deficit and token bucket a second time. In ``lease_end_full_rate`` (400 packets of one SA queued at once, a lease of 64 numbers, renewals answered after 2,000 cycles) 700 packets took 1,461 descriptor reads.", "A queue holds the packets of all the tenant's SAs in one list, so the queued packets of one SA can leave it only through the decision stage. Arrivals after the hold opens go to the hold directly, and other tenants keep their pace (longest gap of tenant 5, 29 cycles)."
   Egress, "The interface specification bounds the gap before the last beat of a cut-through frame, which carries the ICV, at 48 cycles and sets the MAC FIFO start threshold from it. The bound is the measured gap (17 cycles for AES-256-GCM, about 30 for ChaCha20-Poly1305, in ``top_cut_through_9216`` and ``top_cut_through_9216_chacha``) with margin for bank contention, not a worst case derived from the RTL.", "Release 1.0 specified 4,300 bytes, which ignored the gap, and underran at the end of every such frame. The two tests check the new threshold with 1,146.8 and 892.5 bytes to spare."
   Lanes, "The framer's job table keeps eight jobs, and a 128-byte ChaCha20-Poly1305 job holds its entry for about 107 cycles, so a lane takes at most one such job every 13.4 cycles against a budget of 12. The 128-byte ChaCha20-Poly1305 throughput tests still reach 104.5 Gb/s, because the tenants' frames spread over all six lanes.", "A table of 16 entries gave the same throughput (104.62 Gb/s in ``top_throughput_chacha_imix``) for about 57,000 more flops in six lanes."
   Lanes, "Each lane with both suites synthesizes to about 837,000 cells, of which Poly1305 (two full-size multipliers modulo 2^130 - 5) takes about 135,000 and the ChaCha20 generator about 79,000, so the engine grows by more than the plan's estimate of 0.9 to 1.0 million cells. The keystream buffer (12,288 bits), the Poly1305 feed buffer and the key slots are flops.", "A Booth-coded multiplier saved 6 % of the multiplier's area and cut its slack from 247 to 86 ps. Moving the keystream buffer into register-file macros behind the RAM wrapper was not tried."
   Event writer, "The writer holds at most 16 failed event slots. While nine or more wait to be written again, new events are dropped and counted as on a full ring, even when the ring has room.", "Each failed slot needs its own entry until it is written. A memory that refuses every event write fills the table and the ring alike."
   Cache, "Fills and write-backs overlap their memory latency, but each record is finished alone, about 25 cycles a fill and 30 a write-back, first in first out across tenants. A fill can wait 25 cycles for each fill of a thrasher ahead of it, so a tenant that misses as well can see its fill latency rise by up to 25 cycles times the thrasher's MSHR cap, more than 256 cycles for a cap above 10.", "The record path is shared by fills and commands. A faster path needs a second port on the crypto array. A per-tenant arbiter would have to choose among the complete records in the fill buffer. The isolation tests keep the other tenants' SAs cached, so their packets never use the path."
   Cache, "A new miss parks on its tenant's pending list when any way it may evict is dirty and fewer than five of the 64 write-back entries are free, even if the way it would have chosen is clean.", "Testing the chosen way would put the oldest-way search on the path to the pending counters. Valid lines are almost always dirty, because every hit marks its line."
   Cache, "A tenant's overflow lines are capped by its MSHR cap, but the MSHR caps of all tenants may add up to more than 32. Several tenants at their occupancy caps can then still take the overflow lines together, and while fewer than three MSHRs have a free overflow line every new miss into an overflow line parks, whichever tenant it belongs to.", "One tenant keeps at most twice its MSHR cap of the MSHRs from having a free overflow line (``cache_overflow_cap``). Misses into a way need only three free MSHRs and are not held (``cache_miss_storm``)."
   Cache, "A tenant that holds as many overflow lines as its MSHR cap gets no retry of its pending list, even when the head packet would hit or take a way.", "Whether the head packet needs an overflow line is known only at its decision, and a retry must never park again. The lines are freed as their packets commit."
   Cache, "A retry picked just before a TENANT_SET lowers the tenant's ``mshr_cap`` can take one overflow line over the new cap.", "A retry is never parked again, because it would then follow later packets of its SA. The count falls back under the cap as lines are freed."
   Cache and scheduler, "A retry sends only the head packet of a pending list, so a tenant's parked packets, hits included, leave it at one per retry round trip through the cache.", "The scheduler does not know the tenant's room under its MSHR cap, and a second packet could park again behind later packets of its SA (``pending_retry_cap``)."
   Cache, Retries and commands are taken only while at least three MSHRs have a free overflow line and at least three write-back entries are free., "Keeps room for the item and the two ahead of it, so neither ever parks again."
   Cache, Packets parked on a command lock are pinned at unlock and then dropped at dispatch when the command deleted the SA., They are still counted once. The unlock moves them as drops only when the line holds no usable record.
   Cache, "A tenant whose SA range overlaps another's can fill lines of SAs that the other tenant owns. Each such line is charged to the owner's occupancy, so the owner can pass its occupancy cap while the tenant that brought the lines in stays below its own.", "A line belongs to the tenant its record names, so that FLUSH of the owner writes it back. The owner's misses then take its own least recently used ways."
   Cache, "An overflow line stays charged against the MSHR cap of the tenant whose miss claimed it after the line has passed to its record's owner.", The line is freed once the last packet pinning it has committed.
   Cache, "FLUSH sweeps each set once. A line that another tenant's fill brings in for the flushed tenant after the sweep has passed its set, or a line that an ending leader keeps locked, stays cached when FLUSH completes.", "Both need a tenant with an overlapping SA range acting during the FLUSH. The line holds a usable record and is written back at its eviction."
   Cache, "Every fill of a usable outbound record leaves its line dirty, so its eviction is written back even when no packet used the line.", "The fill wrote a lease, and the write-back stores the next sequence number, so the next fill leaves no gap."
   Cache, "A command's fill of a blocked outbound SA writes a lease without leaving its line dirty, so the numbers up to that lease end are skipped.", "A blocked SA drops every packet until SA_DELETE and SA_ADD."
   Cache, "A command lock waits while a fill or unlock of its SA is in the read or decision stage, and while the followers of its SA are spliced ahead of it, one item each.", "This keeps a lock from joining a leader that is ending, which could hand the command a line without a usable record."
   Buffer, "Admission does not share a full buffer by DRR weight. Pages above the minimums go to whichever frame arrives first, so under two-way overload a tenant keeps its weighted share only while its minimum is sized as in the interface specification (``Sizing buffer minimums``). With smaller minimums its frames are refused under ``BUF_FULL``, its queue runs dry and DRR can only divide what was admitted (``top_fairness_two_way``, ``top_fairness_two_way_held``).", "A 9,216-byte frame is lost if any of its 36 pages is refused. Sharing the pool by weight would need admission to know the queues' credit."
   Buffer, "Each tenant keeps its minimum by one of two rules, chosen by ``buf_min_split``. A shared minimum lets a backlog in one direction hold all of it, and the other direction then gets pages only from the pool and its reserve. A split minimum keeps half for each direction, but a backlog in one direction gets only its half before it competes for the pool, so a tenant that runs one way at a minimum sized for one direction must keep the bit clear (``top_fairness_weights_paced``).", "Neither rule lends an idle direction's half to the other. Lending would serve both kinds of tenant, but the lent pages would have to come back before the idle direction's first frames could be stored, and those frames would wait at the ingress port meanwhile."
   Buffer, "The sizing rule of the interface specification counts a tenant's average share of the in-flight bytes. Just after its turn a tenant can hold its whole turn in flight, more than that share, and its next frame then needs pages from the pool or the reserve.", "Found by reasoning. Counting a whole turn in flight for every tenant would need more than the 1,024 pages for the tenants of the fairness target."
   Scheduler, Inbound DRR turns are charged the frame length rather than the bytes that leave., The decapsulated length is known only when the lane finishes. Outbound turns are charged their ESP growth.
   Scheduler, "An outbound fragment, or a frame with a routing header that the engine does not read, under a transport SA that takes the tenant default is charged to its DRR turn and token bucket at its length cut to the IP packet, but leaves with its Ethernet padding.", "The length is cut at classification, before the SA's mode is known at dispatch, and the growth charge that follows dispatch carries only ESP growth."
   Scheduler, "On the idle engine a packet waits 4 cycles for each DRR turn that its queue needs to pay off the debt of the packet before. At the reset ``DRR_QUANTUM`` of 1,024 and weight 1 about every other 1,500-byte packet waits one turn, which gives 4 of the 5 cycles of the latency spread. A smaller quantum times weight adds a turn for each further quantum of debt.", "The debt carries to the next turn as the interface specification states. The latency target names no quantum, and the latency tests run at the reset value with weight 1."
   Dispatch, "The two dispatch FIFOs on RAM use 46 small register-file macros (32 x 46 bits), 22 for the check queue and 24 for the header templates.", "The check queue no longer stores the destination address, which is checked before it. Narrowing the entries to the fields read after the queue would cut more."
   Cache, "Each update of the blocked-SA store takes the read stage for one cycle, at most one in two cycles, so a storm of failed write-backs can cost lookups up to half the read stage.", "The store is a single-port RAM read beside the tags, and updates are read-modify-write."
   Cache, "For 256 cycles after reset the cache takes no lookups or commands while the blocked-SA store is swept to zero.", "The RAM has no reset. Frames queue behind the cache in that time."
   Cache, "A packet fill that waited on a failed write-back of its outbound SA still writes its sequencing and statistics fields and a lease into the blocked record.", "The record is not read again until SA_DELETE and SA_ADD, so the values are never used."
   Cache and sequencing, "A fill of a record whose flags bit 6 is set takes one cycle more, because the sequencing fill waits for the statistics fill.", "Such an SA drops every packet under ``HARD_LIFE``."
   Commit, The commit testbench does not reset in mid-traffic., Its models do not re-initialise on reset. The top-level reset test covers the unit in traffic.
   Reset, "For one cycle after the reset port is asserted, the lanes and the cache still run on their state from before it, while every unit around them is already in reset and the ports are masked.", "Their reset passes a register at their border for timing. A lane's buffer write in that cycle is harmless, because the buffer is cleared."
   Reset, "The lane reset registers and the release register have no reset of their own, so before the reset port has been held for one clock edge the lanes and the cache can run from their power-up values.", "The reset port must be held for at least two edges, as for any synchronous reset."
   Crossbar, "The crossbar matches reads on the one-hot bank that each reader registers beside its page, and trusts it. A reader whose bank disagrees with its page is caught only by the crossbar checker in simulation.", "The bank register takes the decode off the crossbar's match path."
   ESP reader, "The reader offers the crossbar the oldest slot from a register copied from the consume slot. That the crossbar then picks the same cells as before rests on reasoning and on the top-level tests, and a side-by-side run of the old and the new crossbar over one million random cycles.", "Slots between the consume slot and the oldest request never match. The side-by-side testbench is not kept, because it needs the old module."
   RAM wrapper, "The 1R1W wrapper tiles its arrays from ``fakeregfile_64x64`` and ``fakeregfile_32x46`` only, so the engine has 917 such macros in place of 574 (about 187,600 in place of 124,600 square micrometres of macro outline), and arrays that were one macro deep now have a row select after the read.", "The supply stripes of ``fakeregfile_128x64`` start 24 nm from its signal pins, and the router could not reach them without DRC violations in any of seven blocks."
   "Scheduler lists, FIFO", "Reads that synthesis cannot prove in range: a list index of ``mcx_sched_lists`` against its 304 lists, and the slot read of ``mcx_fifo`` at depths that are not a power of two.", "Both indexes are in range by construction (the FIFO pointers wrap at the last slot). Simulation would give unknown values past the end. The reads of the RAM wrappers, egress, buffer, sequencing output, context array, H-power unit, commit and dispatch were made provably in range."

Weaknesses of the testbench
---------------------------

.. csv-table::
   :header: Test, Weakness, Reason
   :widths: 25, 40, 35

   ``top_mixed``, "With event writes of up to 3,000 cycles the engine loses ``NULL_SA`` events on its full queue of four and counts them in ``EVENTS_LOST``, which the specification allows, and the test fails them as missing (seed 21 of a run past the test's own latencies).", "The test expects every event. Its memory latencies keep the queue from filling."
   ``top_mem_error_writes``, "With writes of 200 to 1,500 cycles every MSI comes later than the test's bound of 64 cycles after the records it covers (seeds 21 and 22 of a run past the test's own latencies).", "The bound assumes the test's own write latency. The specification states no delay for an MSI."
   ``top_mem_error_lease``, "With lease writes of 500 to 3,000 cycles the engine drops one frame more under ``HARD_LIFE`` than the model, probably a frame that waited at its lease end for the renewal that the test then refuses (seeds 21 and 22 of a run past the test's own latencies). The log was not traced further.", "The model decides from the test's own latencies which frames a refused renewal reaches."
   "``top_transport_fragments``, ``top_transport6_routing``", "The scoreboard matches a frame that takes the tenant default at dispatch in one queue with the tenant's other bypass or exception frames of its direction, so it checks its order among those frames and not its place among the protected packets of its SA. A test with two such SAs in one tenant could fail on an order that the interface specification allows.", "In each test at most one transport SA of a tenant delivers frames under the default at dispatch. At the ports an unchanged frame shows neither its SA nor whether classification or dispatch chose the default."
   ``top_seq_overflow``, The testbench writes the next sequence number into ``seq_lease`` of each record in host memory after a FLUSH., This stands in for 2^32 packets. A driver never writes a record behind the engine.
   ``top_events``, Every MSI bound allows 64 cycles for the write channel and the engine's pipeline., The specification states no delay for them.
   ``top_events``, The order of drop summaries is checked only where every drop is taken at classification in one direction., Later drops of different SAs may pass one another. Elsewhere only totals are compared.
   ``top_isolation_thrash``, "Its SAs collide only if the cache set is taken from the low SA bits, and an SA returns after only about 14 carried packets of the thrasher.", "The check that every thrasher packet needs its own fill does not depend on the set function. Overflow lines can keep a thrasher's SA cached past its four ways, so ``top_isolation_thrash_in`` and ``top_isolation_miss_storm`` use 360 and 120 SAs. ``top_isolation_miss_storm_deep`` uses 480 SAs per thrasher, each once, because a thrasher may hold about 200 waiting packets there and two packets of one SA waiting together would share a fill."
   "``top_isolation_lease_stall``, ``top_isolation_lease_end``", "A number is checked against the acknowledged lease end when its packet leaves, not when dispatch issues it, so a number issued past the lease whose renewal is answered before the packet leaves is not caught.", "Dispatch cannot be seen at the ports. The lease end check passes in both tests, and ``top_mem_error_lease`` checks the same rule where the renewal is never answered."
   "``top_isolation_overflow``, ``top_isolation_overflow_held``", "Tenant 8 has a buffer minimum of 96 pages, because its frames are checked byte for byte. With 32 pages its frames waited long enough to be refused under ``BUF_FULL``, and the refusals showed only as shifted sequence numbers, because the ingress counters are per direction and the testbench charges every refusal to the loose thrasher. A frame of the tenant with an occupancy cap of zero must leave within 10,000 cycles, a bound of the test and not of the specification. The ports cannot show that its misses took overflow lines, only that the victim order of the specification leaves them no other place.", "The specification states no latency for a miss that waits for an overflow line."
   ``top_fairness_two_way``, "One 65,536-cycle window is measured, not every window.", A two-way run simulates too slowly for more within the 900-second limit of ``make test``.
   ``top_inbound_commands_lanes``, "At least three packets of the SA are accepted and not delivered when each command is issued, but the ports cannot show that they sit in lanes rather than in the queue.", Long packets and a 32 KiB in-flight limit make it likely.
   Every top-level test but ``top_reset_four_state``, "The design starts from random two-state values, so the ``$isunknown`` arm of the reset check cannot fire. ``top_reset_four_state`` runs the outbound smoke test from unknown values.", "The engine masks all 14 control outputs with the port's reset, so in reset the check sees the masks and not the units. An unknown inside a unit shows only from the first edge after reset."
   "Fairness tests other than ``top_fairness_two_way_sized``", "The testbench counts a frame as accepted by its tenant when the ingress port takes it, even if admission then refuses it, so its figure of frames inside the engine overstates a tenant's backlog.", "The DRR figures themselves come from the egress ports. ``top_fairness_two_way_sized`` identifies every frame that leaves and so finds each refused frame."
   ``top_fairness_two_way_sized``, "A tenant's frames inside the engine are counted from the tlast accepted at ingress to the tlast at egress, so they include frames already dispatched. The count shows whether a tenant held frames, not whether its DRR queue held one.", The ports do not show dispatch.
   "``top_mem_error_writeback``, ``top_mem_error_writes``", "The eviction step assumes that SA indices 128 apart share a cache set, which the specification does not state. ``top_mem_error_writes`` accepts either ``OK`` or ``NO_SA`` when it deletes an SA whose write-back failed.", "The model does not know whether that record was stored."
   Command manager testbench, "Its cache model drives neither the blocked-SA answer of a lock nor its refusal, so the command manager's blocked-SA paths are covered at the top level only.", "``top_mem_error_writeback`` and ``top_mem_error_delete_wb`` reach them."
   ``top_mem_error_events``, "A refused slot must be written again within 500 cycles (4 to 5 were seen), and a refused ``EVENTS_LOST`` record is taken as not counting as an event.", "The specification says ""at once"" and does not say whether such a record counts."
   ``top_mem_error_events``, "An MSI may cover records that ``EVT_PROD`` covered up to 64 cycles before its handshake, so an MSI that signals only part of them, with another for the rest, is not caught. Drop summaries lost on a full ring cannot be seen from the ports, so the full-ring step raises no drops.", "Which event lands in a refused slot depends on timing, and only seeds 1 and 2 run."

Checks not run or not complete
------------------------------

.. csv-table::
   :header: Check, Reason
   :widths: 35, 65

   Top-level line coverage, "Only ``top_smoke_outbound`` and ``top_smoke_inbound`` run in Verilator for the line and branch coverage of ``rtl/top``, because the top-level testbench takes about five minutes to build there. Every top-level test gives its cover points from the simulator."
   ``make ci`` run time, "A whole run of ``.ci/run`` on commit ``275d6ac`` took 42:45 on eight cores (lint 10:17, elab 1:02, test 37:32, formal 11:34 and coverage-lines 27:14 side by side, then mutants 5:13 and the coverage report 0:01), more than the half-hour aim, with the equivalence step and the netlist tests beside it. The test stage bounds the run, and its longest runs are the fairness tests (up to 510 s) and the lease queue isolation tests (313 s). ``scripts/ci.sh`` runs one test job for every 4 GB of memory (five here) and lint and the coverage builds two at a time, because eight top-level simulations beside the Verilator builds ran the 23 GB machine out of memory once. A machine with fewer cores or less memory takes longer: on commit ``be3784e``, with the same RTL and tests, a run on another eight-core machine of 23 GB took 77:57 (lint 15:33, formal 20:21, coverage-lines 51:24, test 70:18, mutants 7:39), every stage passing, with the lease queue isolation test taking 790 s against 313 s in that run."
   Test plan cover points, "No test reaches ``sa_add_table_full``, because filling both SPI tables takes over 16,000 SA_ADD commands at the top level."
   ``make formal``, "The commit order proof is bounded to 14 cycles because abc pdr did not converge. The buffer and DRR proofs are unbounded. The exact count of pages above the minimums under both minimum rules (``a_above_min_exact``) had no answer after 13 minutes, so it is checked by the buffer checker in simulation only."
   ``make synth``, "The full design meets 2,353 ps in the synthesis estimate with 3.9 ps to spare (``make synth SYNTH_THREADS=4`` on commit ``eba148f``, ``doc/synthesis.rst``). The estimate times each module against the port budgets of ``syn/mcx.sdc`` and does not know the slack of a path across a module border, and it lists at most five paths. It is an estimate of the layout, and the whole engine has not been laid out in one piece."
   ``make model`` time limit, "Each model check has a wall-clock limit of 300 s. The commit pipeline model, which takes about 20 s alone, ran out of it once when run beside ``make ci`` and ``make pnr`` at a load of about 60, and that run failed. It passed when run again alone."
   Cache pin counts, "The counts stay in a 10,560-bit flop register file (``mcx_regfile``), the one exception to the array limit. A RAM form exists (separate add and unpin sums in six copies of a 128 x 80 array, with a cleared flag per row and a bypass on every copy) and would save about 3,200 square micrometres, but it changes the cache pipeline and was not built."
   ``make pnr``, "``make pnr PNR_JOBS=4 PNR_CORES=2`` passed as a whole on commit ``7856c21`` (RTL of ``e5d5aa6``). 21 blocks whose logic changed after it were laid out again from commit ``b706ea3`` on, and the 13 blocks that the current RTL changed again were laid out on commit ``eba148f`` and proved equal to the current RTL. Both netlist tests passed on the netlist of ``make synth`` of the current RTL (``doc/layout.rst``). These steps were run one by one (``make pnr-layout``, ``make eqcheck`` and ``make gls`` with the changed blocks), not as one ``make pnr``, and every other block keeps the layout and proof of the run that last changed it. The blocks stand for the engine only as far as ``doc/layout.rst`` describes: the full engine has not been placed and routed as one design."
   ``make pnr`` clock trees and buffers, "The clock trees reach the RAM macros up to about 400 ps before the registers (404.6 ps of skew in ``mcx_stats_counters``, 402.7 ps in ``mcx_seq_window``, in the layout run of release 1.0), which pads every macro read path for hold, and the port reference register carries that skew onto the ports. Balancing the macros in the tree was not tried. Hold and port buffers still add 251,139 cells to the 1,065,967 synthesized cells of the blocks (55,679 for hold, 195,460 at the ports). Blocks with many ports get large, sparse cores."
   Layout blocks, "``mcx_parser`` (113,821 cells) and ``mcx_dispatch`` (100,828 cells, with all its sub-units) are laid out whole although they are past 40,000 cells. Three sub-units are laid out at a reduced size. The unit tops and the smaller stages listed in the README are in no block and are timed only by ``make synth``. ``mcx_esp_patch`` and ``mcx_esp_icv_place`` have no register between input and output, so each path carries both port budgets, and several blocks have many pins for their size (``mcx_esp_icv_place`` about 2,300 pins for 2,279 cells)."
   Equivalence, "In 19 of the 62 blocks the RTL leaves values unknown (FIFO reads past the last slot at depths that are not a power of two, index reads, and constant unknowns whose origin was not traced in every block), and the proof lets those values take any value. The check that a changed gate is found runs on the smallest passed block with a gate of each run (``mcx_arb_prio``, 13 cells, ``mcx_dispatch_handoff``, 3,354 cells, and ``mcx_cache_decide``, 4,793 cells), and it has also run on ``mcx_buf_bank``. On a changed gate in ``mcx_parser`` the checker once gave no answer within 1,216 s, so a change in a large block can go unreported."
   Gate-level simulation, "``top_smoke_outbound`` and ``top_smoke_chacha_outbound`` and the reset check passed on the netlist of ``make synth`` of commit ``eba148f``, whose RTL is the current one, and every control output was known and low in reset from unknown values. ``top_smoke_inbound`` last ran on the netlist of the release commit. The runs have no delays, so they show reset and function and not timing, on one seed each. The routed block netlists are not simulated, only proved equal."
