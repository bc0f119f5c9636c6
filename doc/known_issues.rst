Known issues
============

Every unit has RTL and its own testbench, and the units run together as
``mcx_top``. The top-level tests below are marked known-fail. Each line gives
the reason.

Top-level tests that do not pass yet
------------------------------------

.. csv-table::
   :header: Test, Reason
   :widths: 35, 65

   ``top_mixed``, "Inbound frames with a good ICV and 4 wrong pad bytes are counted under ``ICV`` instead of ``PADDING``, and one outbound IPv6 UDP-encapsulated frame on seed 3 leaves with a wrong UDP checksum."
   ``top_throughput_1500``, "Outbound measured 97.9 Gb/s against the 99 Gb/s that the test requires, inbound 99.7 Gb/s. The measurement window includes an idle gap of the testbench's own warm-up drain."
   ``top_esn_wrap``, "When the ESN low half wraps while the window straddles the wrap, a packet is delivered where sequence 2^32 + 1 is due, and the replay and ICV counts differ from the model by one."

Features not complete
---------------------

.. csv-table::
   :header: Feature, Reason
   :widths: 35, 65

   FLUSH, The scheduler has no port yet to drop a tenant's queued and parked packets. The command manager answers FLUSH with ``UNSUPPORTED``.
   STATS_READ, The command manager answers with ``UNSUPPORTED`` until the statistics read port is wired.
   SPI insert depth, The breadth-first path search covers 64 buckets and so finds paths of at most 3 moves. The table refused inserts only above 93 % load in ``spi_move_visibility``.
   IPv6 extension headers, At most five are walked. A sixth makes the frame ``MALFORMED``.

Weaknesses found in the units
-----------------------------

.. csv-table::
   :header: Unit, Weakness, Reason
   :widths: 15, 45, 40

   Lane, "A GCM job of n blocks streams at n/(n+1) blocks per cycle, so back-to-back 64-byte packets leave one idle cycle each.", E_K(J0) takes one slot of the single AES pipeline per job. GMAC and long packets have no bubble.
   Cache, One fill and one write-back are processed at a time and the decision stage reads and writes tags in one cycle., Not yet synthesized. Misses to different SAs wait for each other.
   Cache, A lookup is taken only while at least three MSHRs have a free overflow line., Keeps room for a command and a fill in progress.
   Scheduler, A lease-end stall holds all dispatch until the lease write has its response., The stall is per pipeline rather than per SA.
   Scheduler, The scheduler testbench fails three tests when built with Verilator., Not yet diagnosed. The same tests pass in the simulator.
   Sequencing, A long run of commits can hold off pre-checks on the window port., Commits take the single port first.
   Sequencing, An error response to a lease write is ignored and the slot is released., No policy is specified.
   Commit, The commit testbench does not reset in mid-traffic., Its models do not re-initialise on reset.

Checks not run yet
------------------

.. csv-table::
   :header: Check, Reason
   :widths: 35, 65

   ``make coverage``, Waits until every unit runs at the top level.
   ``make formal``, Waits until every unit runs at the top level.
   ``make synth`` and ``make pnr``, Not run. Only the lane core and ``mcx_ffs_from`` have been through synthesis.
   "Mutants M009, M014, M023 and M024", Survive their tests. Each needs a new test or a proof of equivalence.
