Known issues
============

Every unit has RTL and its own testbench, and the units run together as
``mcx_top``. Every test in ``dv/*/tests.list`` passes except the two
fairness tests below. The other points are targets not yet measured,
weaknesses found in the design, and checks that have not run. Each line gives
the reason.

Top-level tests that do not pass yet
------------------------------------

.. csv-table::
   :header: Test, Reason
   :widths: 35, 65

   ``top_fairness_weights``, "Misses by 20,196 bytes against a bound of 17,408 (weight 8). With network egress never held the engine carries all 150 Gb/s offered, so no queue backs up and the test measures the offered mix rather than the scheduler."
   ``top_fairness_weights_paced``, "With network egress drained at 100 Gb/s, the first 65,536-cycle window misses by 17,770 bytes against 17,408 (tenant 7 below its share) and the second passes (largest 6,562). Not yet known whether tenant 7 stayed backlogged through the first window."

Targets not measured at the top level
-------------------------------------

.. csv-table::
   :header: Target, Reason
   :widths: 35, 65

   Isolation from a tenant that misses on every packet, "No top-level test yet. The cache's own tests cover the victim rules that bound it (``cache_pinned_set_add``, ``cache_occupancy_cap``)."
   Lifetimes and events at the top level, "Covered by the statistics unit tests only (``life_hard_exact``, ``life_inbound_forged``)."

Weaknesses found in the design
------------------------------

.. csv-table::
   :header: Unit, Weakness, Reason
   :widths: 15, 45, 40

   Cache, One fill and one write-back are processed at a time., Misses to different SAs wait for each other's memory latency.
   Cache, A lookup is taken only while at least three MSHRs have a free overflow line., Keeps room for a command and a fill in progress.
   Cache, Packets parked on a command lock are pinned at unlock and then dropped at dispatch when the command deleted the SA., They are still counted once. The lock path does not use the drop splice of an unusable fill.
   Cache and dispatch, "Register arrays over 4,096 bits remain in flops: cache tags (29,568 bits), pin counts (10,560), old-context table (12,448) and the dispatch check queue (8,888).", "The tags are read across a whole set in one cycle. The check queue on a RAM failed ``reset_mid_traffic`` and added two cycles of latency."
   Scheduler, A lease-end stall holds all dispatch until the lease write has its response., The stall is per pipeline rather than per SA.
   Sequencing, An error response to a lease write is ignored and the slot is released., No policy is specified. The AXI master still sets ``STATUS.MEM_ERROR``.
   Commit, The commit testbench does not reset in mid-traffic., Its models do not re-initialise on reset. The top-level reset test covers the unit in traffic.

Checks not run or not complete
------------------------------

.. csv-table::
   :header: Check, Reason
   :widths: 35, 65

   ``make coverage`` in CI, "Not in CI. The top-level testbench did not finish compiling in Verilator within an hour, and several unit testbenches fail only under Verilator because Verilator 5.052 applies two non-blocking writes to one interface member in one time step in the wrong order. Coverage of the passing unit runs was 93.9 % of lines and 94.0 % of branches, which is not a sign-off figure."
   Test plan cover points, Written in ``doc/test_plan.rst`` but not collected.
   ``make formal``, The commit order proof is bounded to 14 cycles because abc pdr did not converge. The buffer and DRR proofs are unbounded.
   ``make synth``, "The full design misses 2,353 ps by 418 ps (best of two attempts; the first missed by 540 ps on the cache LRU update, which was then registered). The worst path runs from the cache's MSHR index register to the per-tenant occupancy counters. ``make synth`` also needs ``SYNTH_MEMORY_MAX_BITS=32768`` until the register arrays above move behind RAM wrappers."
   ``make pnr``, Not run. The full design is 3.8 million cells and must be laid out unit by unit.
   Equivalence and gate-level simulation, Not run.
