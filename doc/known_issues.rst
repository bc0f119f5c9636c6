Known issues
============

The engine is being built along its data path first. Every feature, target and
sign-off step below is missing from the current tree and is listed with the
reason. A release has none of them left.

Features not built yet
----------------------

.. csv-table::
   :header: Feature, Reason
   :widths: 40, 60

   End-to-end outbound and inbound path, "Parser, lookup, one lane, framing and commit are being written and have not run together at the top level."
   Six lanes with per-SA reordering, The single-lane path comes first.
   Commit-time anti-replay and ESN inference, Needs the reordering commit.
   Context cache misses with MSHRs and overflow lines, Needs the host memory model and the AXI master.
   Hitless SA_UPDATE and SA_DELETE, Needs cache misses and drain tracking.
   Cuckoo insertion with moves, SPI insertion needs the command manager.
   Command ring and completions, Commands come after the data path.
   Per-SA and per-tenant statistics and STATS_READ, Come after commands.
   "Lifetimes, events, coalescing and MSI", Come after statistics.
   FLUSH and TENANT_SET caps, Need the command manager and the cache caps.
   Token buckets and in-flight limits, Scheduler runs DRR first.
   RAM access counters (``ACCESS_COUNT``), Added with the throughput tests.

Targets not measured yet
------------------------

.. csv-table::
   :header: Target, Reason
   :widths: 40, 60

   100 Gb/s each direction and 90 % at 64 B outbound, Needs six lanes and the throughput tests.
   "Weighted fairness within one quantum plus 9,216 bytes", Needs the scheduler at the top level.
   Isolation from a thrashing tenant, Needs cache misses and tenant caps.
   96-cycle first-beat latency, Needs cut-through release at the top level.

Checks not run yet
------------------

.. csv-table::
   :header: Check, Reason
   :widths: 40, 60

   ``make model`` (Murphi models of the context protocol and the commit pipeline), Models not written yet.
   ``make coverage``, Waits until every unit runs at the top level.
   ``make formal``, Waits until every unit runs at the top level.
   ``make mutants``, Each unit's share joins when its own tests first pass.
   ``make synth`` and ``make pnr``, Need the full RTL.
