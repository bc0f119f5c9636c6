Known issues
============

Every unit has RTL and its own testbench, and the units run together as
``mcx_top``. Every test in ``dv/*/tests.list`` passes except the unheld
fairness test below. The other points are weaknesses found in the design and
checks that have not run or not met their target. Each line gives the reason.

Top-level tests that do not pass
--------------------------------

.. csv-table::
   :header: Test, Reason
   :widths: 35, 65

   ``top_fairness_weights``, "Misses by 20,525 bytes against a bound of 17,408 (weight 8). With network egress never held the engine carries all 150 Gb/s offered (154 Gb/s on the wire), so no frame is dropped, no queue backs up and DRR never acts. The deviation is the ESP growth of tenant 7's short frames on an offered mix balanced by ingress bytes. Neither egress (217 Gb/s) nor the lanes (326 Gb/s) limit this test, so it cannot build the backlog that the target assumes. ``top_fairness_weights_paced`` measures the target with egress at 100 Gb/s and passes."

Weaknesses found in the design
------------------------------

.. csv-table::
   :header: Unit, Weakness, Reason
   :widths: 15, 45, 40

   Cache, "Fills and write-backs overlap their memory latency, but each record is finished alone, about 25 cycles a fill and 30 a write-back.", The record path is shared by fills and commands. A faster path needs a second port on the crypto array.
   Cache, "A new miss parks on its tenant's pending list when any way it may evict is dirty and fewer than five of the 64 write-back entries are free, even if the way it would have chosen is clean.", "Testing the chosen way would put the oldest-way search on the path to the pending counters. Valid lines are almost always dirty, because every hit marks its line."
   Cache, "A tenant at its occupancy cap misses into overflow lines, which stay taken until a write-back entry frees them. While fewer than three MSHRs have a free overflow line, every new miss into an overflow line parks, whichever tenant it belongs to.", "Overflow lines are not counted against the MSHR cap. Misses into a way need only three free MSHRs and are not held (``cache_miss_storm``)."
   Cache and scheduler, "A retry sends only the head packet of a pending list, so a tenant's parked packets, hits included, leave it at one per retry round trip through the cache.", "The scheduler does not know the tenant's room under its MSHR cap, and a second packet could park again behind later packets of its SA (``pending_retry_cap``). Retries never park again for want of a write-back entry or an MSHR, since the read stage takes them only with both sure to be free."
   Cache, Retries and commands are taken only while at least three MSHRs have a free overflow line and at least three write-back entries are free., "Keeps room for the item and the two ahead of it, so neither ever parks again."
   Cache, Packets parked on a command lock are pinned at unlock and then dropped at dispatch when the command deleted the SA., They are still counted once. The unlock moves them as drops only when the line holds no usable record.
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
   ``top_isolation_thrash``, The thrasher runs outbound only and its SAs collide only if the cache set is taken from the low SA bits., The check that every thrasher packet needs its own fill does not depend on the set function.

Checks not run or not complete
------------------------------

.. csv-table::
   :header: Check, Reason
   :widths: 35, 65

   Top-level line coverage, "Only ``top_smoke_outbound`` and ``top_smoke_inbound`` run in Verilator. The other top-level tests run in the simulator, which counts no lines, and give only cover points. At ``-O0`` a longer top-level test such as ``top_mixed`` takes over four minutes in Verilator, and compiling at ``-O1`` takes several minutes more, which the CI budget does not allow."
   ``dispatch_drops`` and ``mshr_splice_drop`` in Verilator, "The dispatch tag checker's ``a_payload_stable`` fired on seed 2 in some Verilator builds at ``-O1`` and never at ``-O0`` or in the simulator. In the one trace taken it followed a drop packet that waited with no lane chosen. No payload change was shown, and the cause is not known."
   Test plan cover points, "The first seeds of the top-level tests hit 116 of 135 bins. No test reaches a ``mem_error`` status (host memory always answers OKAY), ``sa_add_table_full``, two VLAN tags inbound, ``exc_ike``, inbound ``sa_invalid``, ``flushed`` in either direction, the ``window``, ``udp_csum`` and ``buf_full`` ingress reasons of network ingress and the ``window`` reason of host ingress, or a reset with a frame open on network ingress or host egress."
   ``make formal``, The commit order proof is bounded to 14 cycles because abc pdr did not converge. The buffer and DRR proofs are unbounded.
   ``make synth``, "The full design misses 2,353 ps by 20 ps (third run; 540 ps and 418 ps before the cache decision and tenant counters were pipelined). The three failing paths cross the borders of modules built once (``u_lookup_merge`` into ``u_cache/lookup.desc``, ``lane_done.done``, ``dispatch.resp_ctx``), where synthesis reports its estimate as uncertain. ``make synth`` also needs ``SYNTH_MEMORY_MAX_BITS=32768`` until the two register arrays above move behind RAM wrappers."
   ``make pnr``, Not run. The full design is 3.8 million cells and must be laid out unit by unit.
   Equivalence and gate-level simulation, Not run.
