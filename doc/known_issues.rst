Known issues
============

Every unit has RTL and its own testbench, and the units run together as
``mcx_top``. Every test in ``dv/*/tests.list`` passes except the tests
below, which are marked ``known-fail`` there. The other points are weaknesses
found in the design and checks that have not run or not met their target.
Each line gives the reason.

Top-level tests that do not pass
--------------------------------

.. csv-table::
   :header: Test, Reason
   :widths: 35, 65

   ``top_fairness_weights``, "Misses by 20,525 bytes against a bound of 17,408 (weight 8). With network egress never held the engine carries all 150 Gb/s offered (154 Gb/s on the wire), so no frame is dropped, no queue backs up and DRR never acts. The deviation is the ESP growth of tenant 7's short frames on an offered mix balanced by ingress bytes. Neither egress (217 Gb/s) nor the lanes (326 Gb/s) limit this test, so it cannot build the backlog that the target assumes. ``top_fairness_weights_paced`` measures the target with egress at 100 Gb/s and passes."
   ``top_isolation_lease_stall``, "Seven cached tenants at 12.5 Gb/s each way beside an eighth tenant that sends at a tenth of its share, each packet on an SA that is not cached, with host memory answering reads and writes after 200 to 2,000 cycles. The cached tenants lose up to 7.52 % of their rate (limit 2 %) and their p99 latency rises by up to 2,691 cycles (limit 256). The eighth tenant carried 24 frames with 24 context fills. The first packet of each filled SA waits at dispatch for its lease write, which holds every queue (see the scheduler's weakness below)."
   ``top_isolation_overflow``, "Six cached tenants at 12.5 Gb/s each way beside a thrasher at its occupancy cap of four ways that misses on every packet, and beside tenant 8 with an occupancy cap of zero that sends 120 frames on 16 outbound SAs. Frames of tenant 8 on SAs 896, 897, 902, 907 and 909 leave numbered out of their arrival order. For example, on SA 897 the frame numbered 5 carries the packet that arrived sixth and the one numbered 6 the packet that arrived fifth (13 frames differ from the scapy results, first at the outer ECN bits that tunnel mode copies from the inner header). Six frames of these SAs, the last of each, had not left 900,000 cycles after the last input, and the tenant's counters miss them. The specification numbers the packets of an SA in arrival order. The cached tenants stay within the limits (0.03 % and 47 cycles). With overflow lines counted against the MSHR cap, tenant 8 holds at most 8 of its 16 SAs in overflow lines and parks more often. Then 3 frames differ (SAs 896, 902 and 905), 7 frames of six SAs never leave (110 of 120 left, the slowest in 4,014 cycles), and the cached tenants stay within 0.03 % and 49 cycles."
   ``top_isolation_overflow_held``, "As ``top_isolation_overflow``, with the thrasher's token buckets at a third of its share, so that its filled packets wait and keep their lines. Frames of tenant 8 on 14 of its 16 SAs leave numbered out of their arrival order (18 frames differ) or not at all (18 frames, the last one or two of each of those SAs, had not left 900,000 cycles after the last input). Of the 84 frames that matched, the slowest took 4,826 cycles. The cached tenants stay within the limits (0.03 % and 39 cycles). With overflow lines counted against the MSHR cap, 19 frames differ, 12 never leave, 89 of 120 match (the slowest in 4,091 cycles), and the cached tenants stay within 0.03 % and 36 cycles."
   ``top_isolation_lease_end``, "Seven cached tenants at 12.5 Gb/s each way beside an eighth tenant whose one outbound SA, at about its share in 124-byte frames, runs out of a 64-number lease 15 times while its renewal waits 2,000 cycles for its write response. The cached tenants lose up to 10.22 % of their rate (limit 2 %) and their p99 latency rises by up to 3,366 cycles (limit 256). The specification stops dispatch for every queue at a lease end with the renewal unanswered, so the other tenants wait with the SA. The SA's own numbers are gapless, in order and within the acknowledged leases."
   ``top_fairness_two_way``, "With both directions at 150 Gb/s offered and both egress ports at 100 Gb/s, the tenants with 9,216-byte frames fall short of their share in the one window measured (tenant 6 by 78,393 bytes outbound, tenant 4 by 40,230 inbound, against bounds of 13,312 and 11,264), and tenant 7 (594-byte frames) exceeds its outbound share by 74,187 bytes (bound 17,408). Buffer admission refuses 988 frames outbound and 772 inbound under ``BUF_FULL``, and a jumbo tenant's queue runs dry whenever one of its frames is refused."
   ``top_fairness_two_way_held``, "With buffer minimums raised for the tenants of 9,216-byte frames (280 pages), tenant 7 (weight 8, 594-byte frames) falls short of its outbound share by 143,608 bytes and tenant 8 by 123,950 (bound 17,408), while tenant 6 (weight 4, 9,216-byte frames) exceeds its share by 106,517 bytes (bound 13,312) and tenant 4 by 68,406 (bound 11,264). Inbound shows the same pattern (tenant 7 short by 106,588). DRR carries the debt of a queue that empties, as specified: ``drr_debt_carry`` checks it against a reference DRR, and the debt checker bound into every DRR direction found no turn in this test that started with other than its queue's debt. The shortfall comes from admission. Tenant 7 had 859 of its 1,566 outbound frames refused under ``BUF_FULL``, so its queue ran dry in 134 of 139 turns, while every frame of the jumbo tenants was admitted under their minimums. DRR then divides only the frames that were admitted, and the bound of the specification holds for queues that stay backlogged."

Weaknesses found in the design
------------------------------

.. csv-table::
   :header: Unit, Weakness, Reason
   :widths: 15, 45, 40

   Scheduler, "A fill's lease write takes up to the memory latency, and the first packet of the filled outbound SA waits for it at dispatch, which holds every queue. A lease-end stall does the same.", "Dispatch is in order. The fix would park the waiting packet and every later packet of its tenant in a small FIFO, mask the tenant's outbound queue out of DRR meanwhile, and key the key store by a handle so that parked packets can leave out of order. ``top_isolation_thrash`` and ``top_isolation_miss_storm`` stay within their limits."
   Event writer, "The writer holds at most 16 failed event slots. While nine or more wait to be written again, new events are dropped and counted as on a full ring, even when the ring has room.", "Each failed slot needs its own entry until it is written. A memory that refuses every event write fills the table and the ring alike."
   Cache, "Fills and write-backs overlap their memory latency, but each record is finished alone, about 25 cycles a fill and 30 a write-back, first in first out across tenants. A fill can wait 25 cycles for each fill of a thrasher ahead of it, so a tenant that misses as well can see its fill latency rise by up to 25 cycles times the thrasher's MSHR cap, more than 256 cycles for a cap above 10.", "The record path is shared by fills and commands. A faster path needs a second port on the crypto array. A per-tenant arbiter would have to choose among the complete records in the fill buffer. The isolation tests keep the other tenants' SAs cached, so their packets never use the path."
   Cache, "A new miss parks on its tenant's pending list when any way it may evict is dirty and fewer than five of the 64 write-back entries are free, even if the way it would have chosen is clean.", "Testing the chosen way would put the oldest-way search on the path to the pending counters. Valid lines are almost always dirty, because every hit marks its line."
   Cache, "A tenant's overflow lines are capped by its MSHR cap, but the MSHR caps of all tenants may add up to more than 32. Several tenants at their occupancy caps can then still take the overflow lines together, and while fewer than three MSHRs have a free overflow line every new miss into an overflow line parks, whichever tenant it belongs to.", "One tenant keeps at most twice its MSHR cap of the MSHRs from having a free overflow line (``cache_overflow_cap``). Misses into a way need only three free MSHRs and are not held (``cache_miss_storm``)."
   Cache, "A tenant that holds as many overflow lines as its MSHR cap gets no retry of its pending list, even when the head packet would hit or take a way.", "Whether the head packet needs an overflow line is known only at its decision, and a retry must never park again. The lines are freed as their packets commit."
   Cache, "A retry picked just before a TENANT_SET lowers the tenant's ``mshr_cap`` can take one overflow line over the new cap.", "A retry is never parked again, because it would then follow later packets of its SA. The count falls back under the cap as lines are freed."
   Cache and scheduler, "A retry sends only the head packet of a pending list, so a tenant's parked packets, hits included, leave it at one per retry round trip through the cache.", "The scheduler does not know the tenant's room under its MSHR cap, and a second packet could park again behind later packets of its SA (``pending_retry_cap``)."
   Cache, Retries and commands are taken only while at least three MSHRs have a free overflow line and at least three write-back entries are free., "Keeps room for the item and the two ahead of it, so neither ever parks again."
   Cache, Packets parked on a command lock are pinned at unlock and then dropped at dispatch when the command deleted the SA., They are still counted once. The unlock moves them as drops only when the line holds no usable record.
   Buffer, "Admission does not share a full buffer by DRR weight. Under two-way overload the frames of high-weight tenants with short frames and of tenants with 9,216-byte frames are refused under ``BUF_FULL`` as they arrive, so their queues run dry and DRR can only divide what was admitted (``top_fairness_two_way``, ``top_fairness_two_way_held``).", "Seen at the ports. A 9,216-byte frame is lost if any of its 36 pages is refused, and a tenant's minimum protects only the frames it holds. Sharing the buffer by weight needs admission to know the queues' credit."
   Scheduler, Inbound DRR turns are charged the frame length rather than the bytes that leave., The decapsulated length is known only when the lane finishes. Outbound turns are charged their ESP growth.
   Dispatch, "The two dispatch FIFOs on RAM use 49 small register-file macros (32 x 46 bits).", Narrowing the check entry would cut that.
   Cache, "Each update of the blocked-SA store takes the read stage for one cycle, at most one in two cycles, so a storm of failed write-backs can cost lookups up to half the read stage.", "The store is a single-port RAM read beside the tags, and updates are read-modify-write."
   Cache, "For 256 cycles after reset the cache takes no lookups or commands while the blocked-SA store is swept to zero.", "The RAM has no reset. Frames queue behind the cache in that time."
   Cache, "A packet fill that waited on a failed write-back of its outbound SA still writes its sequencing and statistics fields and a lease into the blocked record.", "The record is not read again until SA_DELETE and SA_ADD, so the values are never used."
   Cache and sequencing, "A fill of a record whose flags bit 6 is set takes one cycle more, because the sequencing fill waits for the statistics fill.", "Such an SA drops every packet under ``HARD_LIFE``."
   Commit, The commit testbench does not reset in mid-traffic., Its models do not re-initialise on reset. The top-level reset test covers the unit in traffic.
   Commit, A packet of an SA becomes a release candidate only after its predecessor's release handshake., "Found by reading, not measured. With egress paced at 100 Gb/s a tenant of short frames held up to 88 frames dispatched and not yet released, which the in-flight limit of 32 KiB bounds."
   Reset, "For one cycle after the reset port is asserted, the lanes and the cache still run on their state from before it, while every unit around them is already in reset and the ports are masked.", "Their reset passes a register at their border for timing. A lane's buffer write in that cycle is harmless, because the buffer is cleared."
   Reset, "The lane reset registers and the release register have no reset of their own, so before the reset port has been held for one clock edge the lanes and the cache can run from their power-up values.", "The reset port must be held for at least two edges, as for any synchronous reset."
   Crossbar, "The crossbar matches reads on the one-hot bank that each reader registers beside its page, and trusts it. A reader whose bank disagrees with its page is caught only by the crossbar checker in simulation.", "The bank register takes the decode off the crossbar's match path."
   ESP reader, "The reader offers the crossbar the oldest slot from a register copied from the consume slot. That the crossbar then picks the same cells as before rests on reasoning and on the top-level tests, and a side-by-side run of the old and the new crossbar over one million random cycles.", "Slots between the consume slot and the oldest request never match. The side-by-side testbench is not kept, because it needs the old module."
   RAM wrapper, "The 1R1W wrapper tiles its arrays from ``fakeregfile_64x64`` and ``fakeregfile_32x46`` only, so the engine has 917 such macros in place of 574 (about 187,600 in place of 124,600 square micrometres of macro outline), and arrays that were one macro deep now have a row select after the read.", "The supply stripes of ``fakeregfile_128x64`` start 24 nm from its signal pins, and the router could not reach them without DRC violations in any of seven blocks."
   "Scheduler lists, FIFO", "Reads that synthesis cannot prove in range: a list index of ``mcx_sched_lists`` against its 224 lists, and the slot read of ``mcx_fifo`` at depths that are not a power of two.", "Both indexes are in range by construction (the FIFO pointers wrap at the last slot). Simulation would give unknown values past the end. The reads of the RAM wrappers, egress, buffer, sequencing output, context array, H-power unit, commit and dispatch were made provably in range."

Weaknesses of the testbench
---------------------------

.. csv-table::
   :header: Test, Weakness, Reason
   :widths: 25, 40, 35

   ``top_seq_overflow``, The testbench writes the next sequence number into ``seq_lease`` of each record in host memory after a FLUSH., This stands in for 2^32 packets. A driver never writes a record behind the engine.
   ``top_events``, Every MSI bound allows 64 cycles for the write channel and the engine's pipeline., The specification states no delay for them.
   ``top_events``, The order of drop summaries is checked only where every drop is taken at classification in one direction., Later drops of different SAs may pass one another. Elsewhere only totals are compared.
   ``top_isolation_thrash``, "Its SAs collide only if the cache set is taken from the low SA bits, and an SA returns after only about 14 carried packets of the thrasher.", "The check that every thrasher packet needs its own fill does not depend on the set function. Overflow lines can keep a thrasher's SA cached past its four ways, so ``top_isolation_thrash_in`` and ``top_isolation_miss_storm`` use 360 and 120 SAs. ``top_isolation_miss_storm_deep`` uses 480 SAs per thrasher, each once, because a thrasher may hold about 200 waiting packets there and two packets of one SA waiting together would share a fill."
   "``top_isolation_lease_stall``, ``top_isolation_lease_end``", "A number is checked against the acknowledged lease end when its packet leaves, not when dispatch issues it, so a number issued past the lease whose renewal is answered before the packet leaves is not caught.", "Dispatch cannot be seen at the ports. The lease end check passes in both tests, and ``top_mem_error_lease`` checks the same rule where the renewal is never answered."
   ``top_isolation_lease_end``, "The lease end with the renewal unanswered is taken as reached when the last number of an acknowledged lease leaves while a lease write of the SA waits for its response. ``SEQ_LEASE`` is one register, so every SA of the test runs on leases of 64.", "The cached tenants' SAs issue 32 numbers in about 4,700 cycles, well past the 2,000-cycle write latency, so only the leased SA reaches its lease end."
   "``top_isolation_overflow``, ``top_isolation_overflow_held``", "A frame of the tenant with an occupancy cap of zero must leave within 10,000 cycles, a bound of the test and not of the specification. The ports cannot show that its misses took overflow lines, only that the victim order of the specification leaves them no other place.", "The specification states no latency for a miss that waits for an overflow line."
   ``top_fairness_two_way``, "One 65,536-cycle window is measured, not every window.", A two-way run simulates too slowly for more within the 900-second limit of ``make test``.
   ``top_inbound_commands_lanes``, "At least three packets of the SA are accepted and not delivered when each command is issued, but the ports cannot show that they sit in lanes rather than in the queue.", Long packets and a 32 KiB in-flight limit make it likely.
   Every top-level test but ``top_reset_four_state``, "The design starts from random two-state values, so the ``$isunknown`` arm of the reset check cannot fire. ``top_reset_four_state`` runs the outbound smoke test from unknown values.", "The engine masks all 14 control outputs with the port's reset, so in reset the check sees the masks and not the units. An unknown inside a unit shows only from the first edge after reset."
   "Fairness tests", "The testbench counts a frame as accepted by its tenant when the ingress port takes it, even if admission then refuses it, so its figure of frames inside the engine overstates a tenant's backlog.", "The DRR figures themselves come from the egress ports."
   "``top_mem_error_writeback``, ``top_mem_error_writes``", "The eviction step assumes that SA indices 128 apart share a cache set, which the specification does not state. ``top_mem_error_writes`` accepts either ``OK`` or ``NO_SA`` when it deletes an SA whose write-back failed.", "The model does not know whether that record was stored."
   Command manager testbench, "Its cache model drives neither the blocked-SA answer of a lock nor its refusal, so the command manager's blocked-SA paths are covered at the top level only.", "``top_mem_error_writeback`` and ``top_mem_error_delete_wb`` reach them."
   ``top_mem_error_events``, "A refused slot must be written again within 500 cycles (4 to 5 were seen), and a refused ``EVENTS_LOST`` record is taken as not counting as an event.", "The specification says ""at once"" and does not say whether such a record counts."
   ``top_mem_error_events``, "An MSI may cover records that ``EVT_PROD`` covered up to 64 cycles before its handshake, so an MSI that signals only part of them, with another for the rest, is not caught. Drop summaries lost on a full ring cannot be seen from the ports, so the full-ring step raises no drops.", "Which event lands in a refused slot depends on timing, and only seeds 1 and 2 run."
   ``make coverage``, "Run alone, it takes a top-level run as current from the dates of the test's file list and test list only.", Inside ``make ci`` every run is fresh.

Checks not run or not complete
------------------------------

.. csv-table::
   :header: Check, Reason
   :widths: 35, 65

   Top-level line coverage, "Only ``top_smoke_outbound`` and ``top_smoke_inbound`` run in Verilator for the line and branch coverage of ``rtl/top``, because the top-level testbench takes about five minutes to build there. Every top-level test gives its cover points from the simulator."
   ``make ci`` run time, "The last whole run took 37 minutes 35 seconds on an eight-core machine with nothing else running (lint 1:04, elab 0:08, test 19:49, mutants 3:11, formal 2:34, coverage 10:49), over the half-hour aim. The longest test runs, ``top_fairness_weights`` (610 s) and ``top_fairness_weights_paced`` (459 s), bound the test stage."
   Test plan cover points, "No test reaches ``sa_add_table_full``, because filling both SPI tables takes over 16,000 SA_ADD commands at the top level."
   ``make formal``, The commit order proof is bounded to 14 cycles because abc pdr did not converge. The buffer and DRR proofs are unbounded.
   ``make synth``, "The full design misses 2,353 ps in the synthesis estimate by 32 ps (``make synth``, the lanes built once, 4,281,567 cells). Every failing path runs from one register through one inverter to a lane border: the registered bank request ``rd.req_bank`` of each lane's ESP reader into the crossbar (32 ps) and the buffer's registered link response ``link.rd_resp_valid`` into each lane (12 ps). The lane is built once for the time its places leave its ports, so the miss is the share of the period that the estimate gives the border, not logic that a change on the sending side can shorten. With the cache built once as well the run missed by 36 ps on the same kind of path at the cache's borders and on the release register into its reset. Closing it needs a register on the receiving side of these ports, or the bank register moved across the border into the crossbar. A register in the crossbar costs a read cycle, and ``top_latency_1500`` measures 95 of its 96 cycles. The best run of the earlier RTL missed by 12 ps (``doc/synthesis.rst``). The estimate lists at most four paths of each kind in a module, so the list of failing paths may be incomplete."
   Cache pin counts, "The counts stay in a 10,560-bit flop register file (``mcx_regfile``), the one exception to the array limit. A RAM form exists (separate add and unpin sums in six copies of a 128 x 80 array, with a cleared flag per row and a bypass on every copy) and would save about 3,200 square micrometres, but it changes the cache pipeline and was not built."
   ``make pnr``, "All 58 layout blocks meet every target at both corners and are proved equal to their RTL, each laid out and checked on its own (``make pnr-layout`` and ``make eqcheck`` per block, ``doc/layout.rst``). The repair on extracted wires after detailed routing was added while the blocks ran, so 13 blocks went through it and 45 did not, and ``make pnr`` has not run end to end on one commit. The repair step's own extraction sees up to about 20 ps less hold slack than the final report, for a reason not found."
   ``make pnr`` clock trees and buffers, "The clock trees reach the RAM macros up to 365 ps before the registers (``mcx_stats_counters``, ``mcx_ctx_array``, ``mcx_seq_window``), which pads every macro read path for hold, and the port reference register carries that skew onto the ports. Balancing the macros in the tree was not tried. Hold and port buffers add about 490,000 cells to the 872,000 synthesized cells of the blocks, because every data input's minimum delay (47 ps) is below the clock uncertainty of 50 ps, which is kept for hold as for setup, plus the hold time. Blocks with many ports get large, sparse cores."
   Layout blocks, "``mcx_parser`` (98,803 cells) is laid out whole although it is past 40,000 cells. Three sub-units are laid out at a reduced size. The logic that ``mcx_dispatch`` holds beside its sub-units (a credit counter, six key-slot counters and the lane outputs) and the four 512 x 1,024 bank RAMs of the buffer are in no block. ``mcx_esp_patch`` and ``mcx_esp_icv_place`` have no register between input and output, so each path carries both port budgets, and several blocks have many pins for their size (``mcx_esp_icv_place`` about 2,300 pins for 2,279 cells)."
   Equivalence, "All 58 routed block netlists are proved equal to the RTL of the commit named in their ``rtl.txt`` (``make eqcheck``). Many blocks were laid out from commits older than the current one, and every RTL file changed since lies outside those blocks by its name, but they were not proved against the current commit itself. In 19 blocks the RTL leaves values unknown (FIFO reads past the last slot at depths that are not a power of two, index reads, and constant unknowns in ten blocks whose origin was not traced), and the proof lets those values take any value. The check that a changed gate is found has run only on ``mcx_arb_prio`` (13 cells)."
   Gate-level simulation, "``top_smoke_outbound``, ``top_smoke_inbound`` and the reset check pass on the netlists of both full synthesis runs of the current RTL (``make gls``), and every control output is known and low in reset from unknown values. The runs have no delays, so they show reset and function and not timing, on one seed each."
