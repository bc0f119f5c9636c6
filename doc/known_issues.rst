Known issues
============

Every unit has RTL and its own testbench, and the units run together as
``mcx_top``. Every test in ``dv/*/tests.list`` passes except the tests
below. The other points are weaknesses found in the design and
checks that have not run or not met their target. Each line gives the reason.

Top-level tests that do not pass
--------------------------------

.. csv-table::
   :header: Test, Reason
   :widths: 35, 65

   ``top_fairness_weights``, "Misses by 20,525 bytes against a bound of 17,408 (weight 8). With network egress never held the engine carries all 150 Gb/s offered (154 Gb/s on the wire), so no frame is dropped, no queue backs up and DRR never acts. The deviation is the ESP growth of tenant 7's short frames on an offered mix balanced by ingress bytes. Neither egress (217 Gb/s) nor the lanes (326 Gb/s) limit this test, so it cannot build the backlog that the target assumes. ``top_fairness_weights_paced`` measures the target with egress at 100 Gb/s and passes."
   ``top_fairness_two_way_held``, "With buffer minimums raised for the tenants of 9,216-byte frames (280 pages), tenant 7 (weight 8, 594-byte frames, at least 189 frames inside the engine) falls short of its outbound share by 142,243 bytes and tenant 8 by 106,188 (bound 17,408), while tenant 6 (weight 4, 9,216-byte frames, at times one frame inside) exceeds its share by 99,752 bytes (bound 13,312). Inbound shows the same pattern (tenant 7 short by 80,233). Seen at the ports, the debt of a queue that empties after a 9,216-byte packet seems not to carry to its next turn."
   ``top_isolation_miss_storm_deep``, "The cached tenants stay within the isolation limits (0.07 % and 73 cycles), but the check that every storm packet has its own context fill fails, with 632 fills for 778 frames. Each thrasher may hold 600 pages of waiting packets, more than its 120 SAs, so packets of one SA can wait together and share a fill, which is a merged miss and not a hit. The ports cannot tell the two apart. The test needs more SAs per thrasher than packets it can hold."
   ``top_fairness_two_way``, "With both directions at 150 Gb/s offered and both egress ports at 100 Gb/s, the tenants with 9,216-byte frames fall short of their share in the one window measured: tenant 6 by 66,029 bytes outbound and 34,447 bytes inbound, tenant 4 by 33,015 and 33,087, against bounds of 13,312 and 11,264. Tenant 7 (594-byte frames) exceeds its outbound share by 62,552 bytes (bound 17,408). The short tenants keep their queues full, while the jumbo tenants had as few as three to six frames inside the engine, because the shared buffer is full and their frames meet ``BUF_FULL`` (991 frames outbound, 761 inbound). On a loaded machine the run also passed the 900-second limit of ``make test`` while reading the counters back."

Weaknesses found in the design
------------------------------

.. csv-table::
   :header: Unit, Weakness, Reason
   :widths: 15, 45, 40

   Cache, "Fills and write-backs overlap their memory latency (28 fills were seen in flight), but each record is finished alone, about 25 cycles a fill and 30 a write-back, and at most eight write-backs wait for responses. At 2,000 cycles of latency the cache writes back at most one line per 250 cycles.", The record path is shared by fills and commands. A faster path needs a second port on the crypto array.
   Cache, "A lookup without a hit waits in the read stage while fewer than two write-back entries are free, and holds the lookups behind it.", "Only write-back responses free entries, so under thrashing with long memory latency this can stall hits of other tenants. ``top_isolation_thrash`` did not show it (worst loss 0.06 %)."
   Cache, A lookup is taken only while at least three MSHRs have a free overflow line., Keeps room for a command and a fill in progress.
   Cache, "Overflow lines keep SAs of a tenant cached beyond its occupancy cap. A thrasher with four ways hit on SAs it had not used for 14 or more of its packets.", "The specification lets overflow lines fall outside the cap. The cap therefore does not bound a tenant's cached footprint."
   Buffer, "Under two-way overload with the default buffer settings, the frames of tenants with 9,216-byte frames meet ``BUF_FULL`` more often than short frames, so their queues run dry and they lose up to 26 % of their weighted share (``top_fairness_two_way``).", "Seen at the ports. A 9,216-byte frame is lost if any of its 36 pages is refused, and a tenant's minimum of 96 pages holds only two such frames for both directions."
   Cache, Packets parked on a command lock are pinned at unlock and then dropped at dispatch when the command deleted the SA., They are still counted once. The lock path does not use the drop splice of an unusable fill.
   Cache and dispatch, "Two register arrays over 4,096 bits remain in flops: the cache's pin counts (10,560 bits) and the dispatch check queue (8,888).", "Every cycle can carry a pin, an unpin at another slot and the set and slot reads, which would need four read ports. The check queue on a RAM failed ``reset_mid_traffic`` and added two cycles of latency."
   Scheduler, A lease-end stall holds all dispatch until the lease write has its response., The stall is per pipeline rather than per SA.
   Scheduler, Inbound DRR turns are charged the frame length rather than the bytes that leave., The decapsulated length is known only when the lane finishes. Outbound turns are charged their ESP growth.
   Sequencing, An error response to a lease write is ignored and the slot is released., No policy is specified. The AXI master still sets ``STATUS.MEM_ERROR``.
   Commit, The commit testbench does not reset in mid-traffic., Its models do not re-initialise on reset. The top-level reset test covers the unit in traffic.
   Commit, A packet of an SA becomes a release candidate only after its predecessor's release handshake., "Found by reading, not measured. With egress paced at 100 Gb/s a tenant of short frames held up to 88 frames dispatched and not yet released, which the in-flight limit of 32 KiB bounds."

Weaknesses of the testbench
---------------------------

.. csv-table::
   :header: Test, Weakness, Reason
   :widths: 25, 40, 35

   ``top_seq_overflow``, The testbench writes the next sequence number into ``seq_lease`` of each record in host memory after a FLUSH., This stands in for 2^32 packets. A driver never writes a record behind the engine.
   ``top_events``, Every MSI bound allows 64 cycles for the write channel and the engine's pipeline., The specification states no delay for them.
   ``top_events``, The order of drop summaries is checked only where every drop is taken at classification in one direction., Later drops of different SAs may pass one another. Elsewhere only totals are compared.
   ``top_isolation_thrash``, "Its SAs collide only if the cache set is taken from the low SA bits, and an SA returns after only about 14 carried packets of the thrasher.", "The check that every thrasher packet needs its own fill does not depend on the set function. Overflow lines can keep a thrasher's SA cached past its four ways. With 120 SAs an inbound thrasher hit the cache on 3 of 116 packets and four outbound thrashers with 30 SAs each on 45 of 556, so ``top_isolation_thrash_in`` and the miss storms use 360 and 120 SAs."
   ``top_fairness_two_way``, "One 65,536-cycle window is measured, not every window.", A two-way run simulates too slowly for more within 900 seconds.
   ``top_inbound_commands_lanes``, "At least three packets of the SA are accepted and not delivered when each command is issued, but the ports cannot show that they sit in lanes rather than in the queue.", Long packets and a 32 KiB in-flight limit make it likely.

Checks not run or not complete
------------------------------

.. csv-table::
   :header: Check, Reason
   :widths: 35, 65

   Top-level line coverage, "Only ``top_smoke_outbound`` and ``top_smoke_inbound`` run in Verilator. The other top-level tests run in the simulator, which counts no lines, and give only cover points. At ``-O0`` a longer top-level test such as ``top_mixed`` takes over four minutes in Verilator, and compiling at ``-O1`` takes several minutes more, which the CI budget does not allow."
   ``dispatch_drops`` and ``mshr_splice_drop`` in Verilator, "The dispatch tag checker's ``a_payload_stable`` fired on seed 2 in some Verilator builds at ``-O1`` and never at ``-O0`` or in the simulator. In the one trace taken it followed a drop packet that waited with no lane chosen. No payload change was shown, and the cause is not known."
   Test plan cover points, "No top-level test reaches a ``mem_error`` status (host memory always answers OKAY), ``sa_add_table_full`` or inbound ``sa_invalid``, whose outcome the specification leaves free."
   ``make formal``, The commit order proof is bounded to 14 cycles because abc pdr did not converge. The buffer and DRR proofs are unbounded.
   ``make synth``, "The full design misses 2,353 ps by 20 ps (third run; 540 ps and 418 ps before the cache decision and tenant counters were pipelined). The three failing paths cross the borders of modules built once (``u_lookup_merge`` into ``u_cache/lookup.desc``, ``lane_done.done``, ``dispatch.resp_ctx``), where synthesis reports its estimate as uncertain. ``make synth`` also needs ``SYNTH_MEMORY_MAX_BITS=32768`` until the two register arrays above move behind RAM wrappers."
   ``make pnr``, Not run. The full design is 3.8 million cells and must be laid out unit by unit.
   Equivalence and gate-level simulation, Not run.
