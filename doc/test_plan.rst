Test plan
=========

The engine is verified at two levels. Units with hard protocols of their own
have their own testbenches under ``dv/<unit>/``. The whole engine is tested
through the ports of ``mcx_top`` by the top-level testbench in ``dv/top/``,
which is written from the interface specification alone.

Top-level testbench
-------------------

The testbench ``tb_top`` drives every port of ``mcx_top`` (instance ``dut``)
with behavioral models written as plain SystemVerilog classes:

.. csv-table::
   :header: Model, Port, Behavior
   :widths: 22, 18, 60

   Host DMA, host ingress, "Bursts at one beat per cycle, optional idle beats (``+ingress_gaps``), or paced to a set rate (``+offered_gbps``)"
   MAC client, network ingress, "Frames at 100 Gb/s line rate or at ``+offered_gbps``, counting 24 bytes of preamble, FCS and gap per frame"
   MAC client, network egress, "Random backpressure (``+egress_stall``, percent of cycles with ``tready`` low). In the cut-through tests it is a FIFO that is always ready and starts each frame on a 100 Gb/s wire once it holds 5,000 bytes of it (``+mac_start_bytes``), the start threshold of the interface specification, or its tlast. A byte that the wire needs before it has arrived fails the test."
   Host DMA, host egress, "Random backpressure (``+host_stall``)"
   Host memory, AXI4 master, "Read latency of 200 to 2,000 cycles (``+mem_latency_min``, ``+mem_latency_max``), write responses after 2 to 30 cycles or, during the traffic of a test that sets them, after ``+mem_write_latency_min`` to ``+mem_write_latency_max`` cycles, responses out of order across IDs, random ready, every outstanding transaction dropped on reset, SLVERR or DECERR on chosen accesses (see `Memory error tests`_)"
   Command driver, AXI4-Lite and memory, "Rings, doorbells, completions, event ring and MSI"
   IPsec peer, network ingress, "ESP frames sealed by scapy with random IVs"

For each test and seed, ``dv/top/gen_traffic.py`` writes the tenants, SAs,
input frames and crypto results into ``dv/tests/cases/top/``. It seals
outbound results and inbound frames with scapy's ESP ``SecurityAssociation``.
Frames with a bad trailer are real ESP sealed with the ``cryptography``
package's ``AESGCM`` or ``ChaCha20Poly1305``, so their ICV is good and only their pad bytes are wrong.
A frame with a bad ICV has one ICV bit flipped, and an IPv6 UDP checksum is
computed again after the flip, so only the ICV is wrong. Every frame also carries the header facts that scapy reads back
from it (addresses, protocol, ports, SPI, sequence number, fragment bits).
In IPv6 transport mode the generator places ESP after the last hop-by-hop or
routing header, as RFC 4303 section 3.1.1 asks, where scapy would keep a
destination options header in clear when no routing header follows it. An
AES-128 key is written into bytes 16 to 31 of the command's ``key`` field, and
bytes 0 to 15 hold zeros unless a scenario puts filler there.

``+suite=chacha`` makes every SA of a scenario ChaCha20-Poly1305, and
``+suite=mixed`` every other SA in the order of their SA_ADD commands. For
these SAs the generator seals each packet again with the ``cryptography``
package's ``ChaCha20Poly1305`` over the nonce, AAD, padding and trailer of the
specification, and it exits with an error unless scapy's ESP packet is the
same. It also checks that scapy opens each good inbound packet into the inner
packet that the peer sealed.

The reference model (``ref_model_c``) decides, from the specification, what
happens to each frame once its last beat is accepted: the ingress reason, the
classification, the lookup and dispatch checks in the specified order, the
sequence number, the replay window with ESN inference, lifetimes, the egress
port and sideband, every counter and every event. The scoreboard matches each
egress frame byte for byte against the head of its flow (one flow per SA, and
one per tenant, direction and port for bypass and exception frames).

At the end of a test the testbench waits for every expected frame and for
``STATUS.IDLE``, then reads back the ingress counters, the tenant counters of
both directions and the counters of every SA with ``STATS_READ``, and the event
ring. The specification leaves the timing of drop summaries free, so their
counts are compared as a total per tenant, which never counts an
``UNKNOWN_SPI`` drop. An expected event without its record fails the test
unless its write was refused, the ring was full when it occurred or, for a
``NULL_SA`` event, the earlier ``NULL_SA`` events not yet written could have
filled the queue of four. Finally the host memory must have no transaction
left within 20,000 cycles.

Throughout a test the host memory model fails every address that is not on a
64-byte boundary and every partial write strobe outside the MSI and the lease
write, the host egress sideband must carry SA 0 whenever ``sa_valid`` is clear,
and a decrypted frame whose sequence number its SA has already delivered
fails. A lease write fails unless the last fill read of its record found a
usable outbound record (valid, outbound, not deleted, of the current epoch and
of the tenant of the last SA_ADD of the index), apart from the one write of
1 + ``SEQ_LEASE`` that may follow an outbound SA_ADD. A case file must be
whole, and a test that expects frames must match at least one.

Running the tests
-----------------

The tests are listed in ``dv/top/tests.list``. You run one with::

    make test TESTS=top_mixed

The generator needs scapy and cryptography from ``make venv``. A test that
cannot run its generator, read its case file or finish within its cycle
watchdog (``+max_cycles``, default 3,000,000) prints ``TEST FAILED``.
``SEEDS=11,12`` runs the chosen tests on those seeds in place of their own.

Seeds beyond those of CI
~~~~~~~~~~~~~~~~~~~~~~~~

Every test not marked ``known-fail`` was also run on seeds that CI does not
use: seeds 11 to 14 for the unit tests and 11 and 12 for the top-level tests,
786 runs in all. Three command manager runs failed (``cmd_basic`` seed 13,
``cmd_ownership`` seed 14 and ``cmd_reset`` seed 11). An SA_ADD that failed at
its lock completed while its key schedule still ran, the key schedule ignored
the next command's start, and the next SA_ADD installed the failed command's
round keys and H powers. The key schedule now restarts on every start, all
three runs pass, and ``cmd_add_after_fail`` sends an SA_ADD straight after one
that fails at its lock, 48 times a run. It failed on seeds 1 and 2 of the old
RTL. One run of ``fifo_depth5`` failed the stream harness's progress bound,
which now counts a quarter of the transfers that the drawn rates offer.

The unit tests then ran on seeds 21 to 36, 2,784 runs, of which four failed,
each on a fault of its testbench:

* ``buf_saturate`` seed 21 held ``tvalid`` on the one beat of a short frame
  while it waited for pages, so the writer took it as a new frame every cycle,
  as a stream must. The source now drops ``tvalid`` while it waits and fails on
  a beat taken that it did not place.
* ``cache_reset_mid_traffic`` seed 36 moved its model to the new epoch on the
  last edge before reset, and a splice taken on that edge was judged by it. The
  model now moves once reset is seen, and the test waits for a read at the
  memory before it resets.
* ``commit_icv_fail_after_later_verified`` seeds 28 and 34 judged the order
  when the verified packet's chain was freed, one cycle before its last beat
  left. The test now waits for that beat.

Seed 37 of ``cache_miss_storm`` then failed its check that the clean tenant's
misses never park. Both parks met the tenant's own MSHR cap of four, because an
MSHR is held until the record path finishes its fill behind the storm tenants'
fills, as the architecture states. The test now fails a park of that tenant
below its cap and a count of its MSHR lists above the cap, and it passes on
seeds 1, 2 and 21 to 60.

Some top-level tests were also run with their stalls and host memory latencies
well past those of ``dv/top/tests.list`` (egress and host stalls up to 80 %,
reads up to 3,000 cycles), 46 runs of 22 tests. Five failed, each on a bound
of the testbench and not on a rule of the specification, as far as the logs
were read. With event writes of up to 3,000 cycles ``top_mixed`` lost
``NULL_SA`` events on the full queue of four, which the specification allows
and the test does not model. ``top_mem_error_writes`` saw MSIs later than its
bound of 64 cycles. ``top_mem_error_lease`` with lease writes of 500 to 3,000
cycles dropped one frame more under ``HARD_LIFE`` than its model, a frame that
waited for the renewal that the test then refused. These runs are listed in
``doc/known_issues.rst``.

``make test`` starts the longest runs first, in the order of the expected
seconds in ``dv/expected_seconds.txt``, so that no long top-level test starts
late in the stage. The table gives the CPU seconds of the longest seed of each
top-level test, which is about what a run takes on a core of its own. A test
that the table leaves out is taken as 120 s at the top level and 3 s in a
unit. Each result line gives the number of runs done, the elapsed time and the
wall and CPU seconds of the run, and once a minute the runner names the runs
still going. When the runner is stopped, it kills the runs still going.

A run that takes more than 900 s of wall time (``TEST_TIMEOUT``) is stopped
and fails, even when the test is marked ``known-fail``. The option word
``timeout=N`` gives one test a limit of its own. A limit must be at least
three times the test's expected seconds, because a loaded machine slows every
run, and the runner names each test that breaks this rule when it starts. The
fairness tests and ``top_isolation_miss_storm_deep`` have 2,400 s, because
they simulate one or two windows of 65,536 cycles at full load in both
directions and took up to 22 minutes on a loaded eight-core machine.

``make ci`` runs the CI stages side by side where one does not need the
result of another, and prints a table of their start and wall times, then the
closing line of ``make test`` (``N passed, N failed``) last. It exits non-zero
when any stage fails or when the test stage gives no closing line. ``JOBS``
sets the number of cores, which is every core by default.

=====================  ==================================================  ============================  ===================
Stage                  Target                                              Starts                        Jobs
=====================  ==================================================  ============================  ===================
test                   ``make test``                                       at once                       every core
coverage-lines         ``make coverage-lines``                             at once                       half of the cores
formal                 ``make formal``                                     at once                       one for each proof
lint                   ``make lint``                                       at once                       half of the cores
elab                   ``make elab``                                       at once                       one
mutants                ``make mutants-ci MUTANTS_BASELINE=build/test``     when test ends                every core
coverage-report        ``make coverage-report``                            when test and                 one
                                                                           coverage-lines end
=====================  ==================================================  ============================  ===================

Every top-level test runs once in the simulator, and its cover points come
from that run (see `Cover points`_). The two tests of ``COVERAGE_TOP_TESTS``
run once more, in Verilator, for line coverage. The mutants start after the
tests because the passing runs of ``make test`` stand for their fault-free
baseline, so no test runs again for it.

A whole ``make ci`` of the release (commit ``aa7b604``, RTL of commit
``3a7b0f5``), run by ``.ci/run`` in a fresh clone on the eight-core machine,
took 34:25 (34:40 with the installs of ``.ci/run``). The stages below ran side
by side, so each wall time includes the wait for cores. The layout step of
``make pnr`` ran beside it the whole time, four blocks at a time, and ``make
synth`` for its last four minutes, with a load of 35 to 75 runnable
processes, so these times are longer than those of a run alone. An earlier
run with only ``make fairness-long`` beside it took 29:35.

=========================  ===========  ===========  ====================================================
Stage                      Start (m:s)  Wall (m:s)   Result
=========================  ===========  ===========  ====================================================
test                       0:00         31:04        455 passed, 0 failed, 3 known failures, 151:38 of CPU
coverage-lines             0:00         21:24        lines 99.4 %, branches 98.5 %
formal                     0:00         34:15        6 of 6 proofs and covers pass
lint                       0:00         20:30        28 builds, no finding
elab                       0:00         3:34         28 builds, no finding
mutants                    31:04        3:21         45 killed, M047 survives as waived, baseline from the test runs
coverage-report            31:04        0:01         148 of 149 planned bins, one excused
=========================  ===========  ===========  ====================================================

Every run starts the state of ``dut`` from random two-state values drawn from
the seed, so an unknown value never reaches an engine output and the
``$isunknown`` arm of the reset check cannot fire there. The option word
``four-state`` in a test list runs a test without that start, so that the
design starts from unknown values and only its reset makes the outputs known.
``top_reset_four_state`` runs ``top_smoke_outbound`` that way.

.. csv-table::
   :header: Test, Stimulus, Pass condition
   :widths: 24, 46, 30

   ``top_smoke_outbound``, "One tenant and one outbound SA (tunnel over IPv4, GCM-256) added through the command ring, six packets", "Frames, sequence numbers and counters match"
   ``top_smoke_inbound``, "The same inbound, with random IVs from the peer", As above
   ``top_mixed``, "Four tenants with bypass, drop and exception defaults, twelve SAs covering tunnel and transport, IPv4 and IPv6 outer and inner, UDP encapsulation, GCM-128, GCM-256 and GMAC, ESN on one inbound SA. Bypass, policy discard, null SA, non-IP outbound, another tenant's SA index and SPI, unknown SPI, destination mismatch, ICV failure, bad padding, replays, IKE and non-ESP inbound frames, MAC errors, bad IPv4 checksums, short and truncated frames, one and two VLAN tags. SA_ADD and SA_DELETE from the wrong tenant in mid-traffic. Backpressure on both egress ports.", "As above, commands fail with ``OWNERSHIP`` and traffic of the named SAs is unchanged"
   ``top_lengths``, "Inner packets of 64 to 79, 512 to 527 and 1,456 to 1,471 bytes on six SAs of both directions, and a 9,216-byte frame on each", As above
   ``top_icv_fail_after_later``, "A 8,800-byte packet with a bad ICV, then a short good packet of the same SA, then good copies of both numbers", "The long packet is dropped under ``ICV``, the short one is delivered, the first number is still accepted, the second is a replay"
   ``top_reset_mid_traffic``, "Reset at a random point with both directions loaded. In the first cycle after reset, a host ingress beat, an AXI4-Lite read and write of ``CTX_EPOCH``, and ready egress and memory ports. A new epoch, SAs added again with fresh keys except one, and more traffic.", "Nothing sent before the reset is sent twice or wrong, the write is served first, ingress stays closed until ``ENABLE``, the SA left out is ``SA_INVALID`` and its old SPI is ``UNKNOWN_SPI``"
   ``top_latency_1500``, "A warm-up packet caches the SA, then 32 outbound packets of 1,500 bytes (tunnel over IPv6, GCM-256), each sent once the one before has left and ``STATUS.IDLE`` is set. Two packets start on each phase of the cycle count modulo 16, every other one within 32 cycles of the idle status and the rest 64 to 511 cycles after it. Host at one beat per cycle, no egress backpressure, the tenant at weight 1 and the reset ``DRR_QUANTUM``.", "The first output beat of every packet within 96 cycles of its first input beat being offered, and first beats on all 16 phases. The test prints every figure, the worst and the spread."
   ``top_throughput_1500``, "240 frames of 1,500 bytes each way", "Rate of each direction at least 100 Gb/s"
   ``top_throughput_128``, "2,000 frames of 128 bytes each way", As above
   ``top_throughput_9216``, "60 frames each way of 9,216 bytes on the stream, the longest the engine takes", As above
   ``top_throughput_imix``, "1,200 packets each way in the simple IMIX (frames of 64, 594 and 1,518 bytes in the ratio 7:4:1, shuffled in blocks of 12). Inbound frames carry the same inner packets sealed by the peer.", As above
   ``top_throughput_64_out``, "3,000 outbound frames of 64 bytes, offered at 100 Gb/s, with no inbound traffic", "Outbound rate at least 90 Gb/s"
   ``top_throughput_one_sa_128``, "As ``top_throughput_128``, with one tenant whose single outbound and single inbound SA carry every frame", "As ``top_throughput_128``, and every frame of the SA in order with gapless numbers"
   ``top_throughput_one_sa_1500``, "As ``top_throughput_1500`` on one SA each way", As above
   ``top_throughput_one_sa_9216``, "As ``top_throughput_9216`` on one SA each way", As above
   ``top_throughput_one_sa_imix``, "As ``top_throughput_imix`` on one SA each way", As above
   ``top_throughput_one_sa_64_out``, "As ``top_throughput_64_out`` on one outbound SA", "Outbound rate at least 90 Gb/s, frames in order with gapless numbers"
   ``top_fairness_weights``, "Eight tenants with weights 1, 1, 2, 2, 4, 4, 8 and 8 and one cached AES-256-GCM tunnel SA each, ``DRR_QUANTUM`` of 1,024, no rate limit. Outbound frames offered at 150 Gb/s in total, in proportion to the weights, with no egress backpressure.", "In each of two 65,536-cycle windows, every tenant's bytes on network egress are within its weight x ``DRR_QUANTUM`` + 9,216 bytes of its weighted share of the bytes that left"
   ``top_fairness_weights_paced``, "The same, with network egress drained at 100 Gb/s as a MAC would", As above
   ``top_rekey_three_lanes``, "Ten outbound packets of 3,000 to 6,000 bytes and five long inbound packets on two SAs of one tenant, then SA_UPDATE of both with new keys. Six more outbound packets while the commands run, then both SAs under the new keys. Memory latency of 20 to 80 cycles, so the commands meet the packets in the lanes and the queue. The inbound packets follow the outbound ones, so the network port does not finish them early.", "Packets admitted before the doorbell carry the old key, packets admitted after the completion the new key, and those in between either. Numbers and windows carry on. A STATS_READ after each completion counts every packet admitted before its doorbell. Each command meets jobs of the outbound SA in at least three lanes and of the inbound SA in at least one, because five inbound packets beside ten outbound ones cannot hold three of the six lanes."
   ``top_delete_inflight``, "The same load, then SA_DELETE of both SAs while another outbound SA of the tenant keeps sending. Packets of the deleted SAs after the completions.", "Packets admitted before the doorbell are sent, later ones are ``SA_INVALID`` (outbound) and ``UNKNOWN_SPI`` (inbound), the other SA is untouched, and the STATS_READ check holds"
   ``top_esn_wrap``, "Two inbound ESN SAs (windows of 64 and 1,024) climb to 2^32 - 1 with two holes, cross into the next high half, then fill the holes, repeat numbers on both sides, and send a packet behind the window and one sealed with a high half that cannot be inferred", "Late numbers below the wrap are delivered, repeats are ``REPLAY``, wrongly inferred high halves are ``ICV``, per the specification's ESN inference"
   ``top_isolation_thrash``, "Four tenants with one cached SA each way at 15 Gb/s per tenant and port, first alone, then beside a fifth tenant that offers 60 Gb/s on 120 outbound SAs with a cap of four ways", "Every other tenant keeps at least 98 % of its carried rate and its 99th-percentile first-beat latency rises by at most 256 cycles, each direction on its own. The thrasher needs one context fill per packet."
   ``top_seq_overflow``, "Outbound SAs started at 2^32 - 3 (no ESN), 2^32 - 2 (ESN) and 2^64 - 3 (ESN), six packets each", "The last numbers are sent, the next packet is ``SEQ_OVERFLOW`` with one ``SEQ_OVERFLOW`` event, later ones are ``HARD_LIFE``. The ESN SA below 2^64 carries on past 2^32."
   ``top_lifetimes``, "Soft and hard limits in packets and in bytes on two outbound and two inbound SAs, an inbound packet with a bad ICV before the limit, and packets after each expiry", "Packets and drops, per-SA counters, and one ``SOFT_LIFE`` before one ``HARD_LIFE`` per SA"
   ``top_events``, "Policy drops and null-SA frames under each tenant default, in groups separated by more than ``EVT_COAL_TIMER`` (count 4, timer 1,000 cycles), including IPv6 and fragments", "Null-SA records with protocol, ports and addresses, drop summaries that split each tenant's drops in order, and the MSI rule"
   ``top_event_ring_full``, "Ten null-SA events into a ring of four records, then two more after the driver empties it, with ``EVT_COAL_COUNT`` of zero", "The ring fills, ``EVENTS_LOST`` counts six, the first record after room is ``EVENTS_LOST`` with a count of six, and every record is signalled on its own"
   ``top_command_status``, "Commands that fail at each step of the order of checks, NOP, an unknown opcode and FLUSH, then traffic on the SAs", "Each status matches the model and the traffic is unchanged"
   ``top_mem_error_fill``, "Tenant 3 warms an outbound and an inbound SA and is flushed. Four packets on each SA then miss while both record fills are answered with an error after 1,500 cycles (every beat of one, beat 9 alone of the other), and four more packets follow.", "The packets on the failed fills are ``SA_INVALID``, each record is read once, one ``MEM_ERROR`` event (access 1) names each SA, and the later packets fill again and pass"
   ``top_mem_error_command``, "Fetch errors on NOP, SA_ADD, SA_UPDATE, SA_DELETE, TENANT_SET, STATS_READ and FLUSH, then SA_DELETE and SA_UPDATE on flushed SAs whose record fills fail", "Each completes with ``MEM_ERROR`` and changes nothing. The SA that SA_ADD failed to add is added afterwards, the old keys stay, the failed FLUSH evicts nothing, and one ``MEM_ERROR`` event (access 1) names each SA of a failed fill."
   ``top_mem_error_writes``, "Tenant 3 holds one cache way. A miss on SA 176 evicts SA 48, whose write-back fails. SA_DELETE of tenant 3 and FLUSH of tenant 4 meet write-back errors, then a completion, an event record and an MSI write fail.", "One ``MEM_ERROR`` event (access 3) per SA, SA_DELETE and FLUSH complete with ``MEM_ERROR`` after taking effect, no refused write is repeated, ``CPL_PROD`` advances past the lost completion, the failed event slot is written again at once with an ``EVENTS_LOST`` record of one that ``EVT_PROD`` then covers, and a later MSI arrives"
   ``top_mem_error_lease``, "``SEQ_LEASE`` of 8. Packets of one SA, one at a time, while its lease renewal fails, and a FLUSH before a fill whose lease write fails on a second SA.", "No number past the last acknowledged lease end, every later packet of either SA is ``HARD_LIFE``, one ``MEM_ERROR`` event (access 2) per SA and no ``HARD_LIFE`` event"
   ``top_mem_error_writeback``, "Tenant 3 holds one cache way. Inbound SA 49 passes four packets, is written back by FLUSH, passes four more, and is evicted by a miss on SA 177 while its write-back fails. Then a replay of its sixth packet and a new one, SA_UPDATE and STATS_READ of SA 49, two more packets, SA_DELETE, SA_ADD with new keys and three packets. Outbound SA 64 of tenant 4 does the same, with its write-back failing under FLUSH.", "One ``MEM_ERROR`` event (access 3) per SA. SA_UPDATE and STATS_READ complete with ``MEM_ERROR``, every packet of the blocked SA (the replay too) is ``SA_INVALID``, and none of these packets and commands reads the SA's record. SA_DELETE and SA_ADD complete with ``OK`` and the packets after them pass."
   ``top_mem_error_delete_wb``, "Tenant 3 writes outbound SA 50 and inbound SA 51 back by FLUSH, passes packets on both, and deletes both while their write-backs fail. Then packets of both, STATS_READ and SA_ADD of SA 50 while its old record is still valid, more packets of SA 50, and SA_ADD of both after the driver clears the valid bytes.", "Both SA_DELETEs complete with ``MEM_ERROR`` and one ``MEM_ERROR`` event (access 3) names each SA. Packets of SA 50 are ``SA_INVALID``, those of SA 51 are ``UNKNOWN_SPI``. STATS_READ completes with ``MEM_ERROR``, and neither it nor the packets read the record of SA 50. SA_ADD completes with ``BAD_CONFIG``, the later packets still do not pass, and both SAs work once added again."
   ``top_mem_error_lease_evict``, "``SEQ_LEASE`` of 8. An outbound SA's renewal fails while packets go one at a time. Then SA_UPDATE, two packets, FLUSH, two packets that fill the record again, SA_UPDATE, two packets, SA_DELETE and SA_ADD with new keys, and three packets.", "Every packet after the expiry is ``HARD_LIFE``, through both SA_UPDATEs and the fill, and counted per SA. One ``MEM_ERROR`` event (access 2) and no ``HARD_LIFE`` event. The SA added again passes."
   ``top_mem_error_events``, "A ring of 16 records, ``EVT_COAL_COUNT`` of 4 and host ingress at 80 Gb/s. Groups of null-SA frames of tenants 3 and 4, policy drops of tenants 5 and 6 and packets of tenant 3 on a fill that fails, while memory refuses chosen event record writes after 200 cycles: one slot, one slot and its first rewrite, the same early in a burst with a refusal after 20 cycles, and two slots three apart. Then one slot is refused always while 24 null-SA events, a NOP, a STATS_READ and three packets go through, and memory takes it again.", "Each refused slot is written again within 500 cycles, once more for a refused rewrite, and holds an ``EVENTS_LOST`` record of one. Behind the first refusal of each step held for 200 cycles, at least one record was issued (three in the step of two slots). ``EVENTS_LOST`` rises by the events refused. With the slot always refused, ``EVT_PROD`` stays at it, exactly 15 records are kept behind it, ``EVENTS_LOST`` rises by the events raised less those kept, the slot is written at most once per new event, and the commands and packets complete. Once memory takes the slot, ``EVT_PROD`` covers the ring and the first record after room is an ``EVENTS_LOST`` record of every loss not yet reported."
   ``top_isolation_thrash_in``, "As ``top_isolation_thrash``, with the fifth tenant offering 60 Gb/s of inbound ESP on 360 inbound SAs", As ``top_isolation_thrash``
   ``top_isolation_miss_storm``, "Four tenants with one cached SA each way at 12 Gb/s per tenant and port, first alone, then beside four thrashers. Each thrasher offers 25 Gb/s outbound (twice its share of eight equal weights) round robin over 120 SAs 32 indices apart, with caps of four ways and four MSHRs. Host memory answers in 200 to 2,000 cycles.", "As ``top_isolation_thrash``, and the thrashers' dirty victims are written back"
   ``top_isolation_miss_storm_deep``, "The same, with the default buffer quota of 600 pages for each thrasher instead of 24, and 480 SAs 8 indices apart per thrasher, each used once", As above
   ``top_isolation_overflow``, "Six tenants with one cached SA each way at 12.5 Gb/s per tenant and port, first alone, then beside two more. The thrasher (tenant 7) offers 37.5 Gb/s outbound, three times its share, on 720 SAs 16 apart, each used once, with a cap of four ways, eight MSHRs and a quota of 600 pages. Tenant 8 has an occupancy cap of zero and a buffer minimum of 96 pages, and sends 120 frames at half its share round robin over 16 outbound SAs.", "As ``top_isolation_thrash``, with one context fill per thrasher packet. Every frame of tenant 8 leaves byte for byte within 10,000 cycles of its first input beat."
   ``top_isolation_overflow_held``, "As ``top_isolation_overflow``, with the thrasher's token buckets at a third of its share (rate 314, burst 16 KiB), so that its filled packets wait in its queue and keep their lines", As ``top_isolation_overflow``
   ``top_isolation_lease_stall``, "Seven tenants with one cached SA each way at 12.5 Gb/s per tenant and port, first alone, then beside an eighth tenant that sends one outbound frame for every 70 of theirs (a tenth of its share) round robin over 120 SAs 128 apart, with caps of four ways and four MSHRs. Host memory answers reads and writes after 200 to 2,000 cycles.", "As ``top_isolation_thrash``, with one context fill per packet of the eighth tenant. No number leaves at or past the lease end that host memory has acknowledged for its SA."
   ``top_isolation_lease_end``, "Seven tenants with one cached SA each way at 12.5 Gb/s per tenant and port, first alone, then beside an eighth tenant that offers about its share in 124-byte frames on one cached outbound SA. ``SEQ_LEASE`` of 64, write responses after 2,000 cycles, reads after 200 to 2,000.", "The seven tenants as in ``top_isolation_thrash``. The leased SA's frames leave in order with gapless numbers, none at or past the lease end that host memory has acknowledged, and at least one of the last 16 numbers of an acknowledged lease leaves while the renewal is unanswered."
   ``top_fairness_two_way``, "``top_fairness_weights_paced`` in both directions at once. Each tenant also has an inbound SA, network ingress offers the peer's frames at 150 Gb/s in proportion to the weights, and host egress is drained at 100 Gb/s.", "Each direction on its own, as ``top_fairness_weights``. Inbound frames are charged their ESP frame length."
   ``top_fairness_two_way_held``, "The same, with buffer minimums by frame size (280 pages for the tenants of 9,216-byte frames, 80 for 1,518 and 40 for 594 bytes), so that every queue can stay backlogged", As above
   ``top_fairness_two_way_sized``, "The same, with split buffer minimums (``buf_min_split`` set) of twice the larger direction's need under the specification's sizing rule (40, 30, 54, 166, 98, 184, 180 and 180 pages for tenants 1 to 8, as in its table) and enough frames offered to outlast every window measured. One window in ``make test``, four consecutive windows in ``make fairness-long`` (``top_fairness_two_way_sized_long``).", "As above. The log also gives each tenant's frames refused under ``BUF_FULL`` and its fewest frames inside the engine in each window."
   ``top_inbound_commands_lanes``, "Eight inbound packets of 7,000 to 8,800 bytes on one SA at 200 Gb/s, then SA_DELETE of the SA. Eight more on a second SA (ESN, IPv6, UDP encapsulation), then SA_UPDATE of it. Packets of both SAs after the completions. Memory latency of 20 to 80 cycles.", "At least three packets of the SA are inside the engine when each command is issued. Packets admitted before the doorbell are delivered, later ones of the deleted SA are ``UNKNOWN_SPI`` and those of the updated SA decrypt under the new key. The STATS_READ check holds."
   ``top_flush_two_way``, "A tenant whose token buckets (rate 1, burst 0) let one packet per direction leave while five more wait in each queue, then FLUSH, TENANT_SET without a rate limit and more packets on both SAs. A second tenant sends throughout.", "The waiting packets are ``FLUSHED`` in the tenant and SA counters, numbers and windows carry on after the flush, and the other tenant is untouched"
   ``top_parser_edges``, "Inbound ESP with two VLAN tags (802.1Q and 802.1ad in both orders), IKE over IPv4 and IPv6 and a NAT keepalive under the exception default, headers that end just inside and just past the parse window in each direction (an IPv6 destination options header), and inbound UDP checksums that are wrong or zero over IPv6, wrong or right and nonzero over IPv4, and wrong on a plain UDP packet", "Frames, counters and statuses match the model, with ``WINDOW`` and ``UDP_CSUM`` at ingress and ``EXC_IKE`` on host egress"
   ``top_buf_full_in``, "Network ingress at one beat per cycle with host egress stalled in 90 % of cycles. A tenant with a quota of eight pages sends 40 inbound frames of 1,500 bytes, and a tenant with the default quota sends beside it.", "Some frames of the small-quota tenant are ``BUF_FULL``, every accepted frame is delivered byte for byte, and the other tenant loses nothing"
   ``top_reset_open_frames``, "A reset while a 9,000-byte frame is half received on network ingress, with the rest of that frame offered without ``sof`` from the first cycle after the reset. Then a reset while a decrypted 9,000-byte frame is half sent on host egress, stalled in 95 % of cycles. A register read in the first cycle after each reset.", "Outputs are quiet in reset, egress ``tvalid`` is low and ingress is closed in the first cycle after it, the read returns the reset value, the tail beats are discarded and not counted, and no frame from before a reset leaves after it"
   ``top_cut_through_9216``, "A warm-up packet, then 9,216-byte outbound frames on one AES-256-GCM tunnel SA over IPv4, three alone on the idle engine and then four back to back, into the MAC FIFO model", "Every frame matches, no underrun, and at least one frame left cut-through"
   ``top_cut_through_9216_chacha``, "As ``top_cut_through_9216`` on a ChaCha20-Poly1305 SA", As above
   "``top_smoke_chacha_outbound``, ``top_smoke_chacha_inbound``", "As ``top_smoke_outbound`` and ``top_smoke_inbound`` on a ChaCha20-Poly1305 SA", As ``top_smoke_outbound``
   ``top_modes_chacha``, "One ChaCha20-Poly1305 SA each way for tunnel over IPv4, tunnel over IPv6 and transport over IPv4 and IPv6, each with and without UDP encapsulation, eight packets each way on each, with VLAN tags and backpressure on both egress ports", As ``top_smoke_outbound``
   ``top_mixed_chacha``, "As ``top_mixed`` with every SA ChaCha20-Poly1305, so the forged tags, bad padding and replays meet the new suite", As ``top_mixed``
   ``top_mixed_suites``, "As ``top_mixed`` with every other SA ChaCha20-Poly1305 and the rest as in ``top_mixed``, so jobs of both suites follow one another in the lanes", As ``top_mixed``
   ``top_lengths_chacha``, "As ``top_lengths`` on ChaCha20-Poly1305 SAs, so every payload ends 0 to 15 bytes past a 16-byte block, and a 9,216-byte frame each way", As above
   "``top_icv_fail_after_later_chacha``, ``top_rekey_three_lanes_chacha``, ``top_delete_inflight_chacha``, ``top_esn_wrap_chacha``, ``top_seq_overflow_chacha``, ``top_lifetimes_chacha``, ``top_inbound_commands_lanes_chacha``, ``top_flush_two_way_chacha``", "The test without the suffix, with every SA ChaCha20-Poly1305. In ``top_flush_two_way_chacha`` the packets after FLUSH fill their SAs from the records written back.", The checks of the test without the suffix
   ``top_reset_mid_traffic_suites``, "As ``top_reset_mid_traffic`` with every other SA ChaCha20-Poly1305, so the reset meets jobs of both suites in the lanes", As ``top_reset_mid_traffic``
   ``top_latency_1500_chacha``, "As ``top_latency_1500`` on a ChaCha20-Poly1305 SA", As ``top_latency_1500``
   "``top_throughput_chacha_128``, ``_1500``, ``_9216``, ``_imix``, ``_64_out``", "The throughput test of the same size with every SA ChaCha20-Poly1305", "The target of the AES-256-GCM test, 100 Gb/s each way (90 Gb/s for 64-byte outbound frames)"
   "``top_throughput_chacha_one_sa_128``, ``_1500``, ``_9216``, ``_imix``, ``_64_out``", "The one-SA throughput test of the same size on a ChaCha20-Poly1305 SA each way", As above
   ``top_throughput_mixed_suites``, "As ``top_throughput_imix`` with the SAs of tenants 1 and 3 ChaCha20-Poly1305 and those of tenants 2 and 4 AES-256-GCM, so both suites share every lane at line rate", "100 Gb/s each way"
   ``top_aes128_key``, "An outbound AES-GCM-128 tunnel SA over IPv4 with 200-byte frames, an outbound GMAC-128 SA and an inbound AES-GCM-128 SA, each added with bytes 0 to 15 of ``key`` set to 0xa0 to 0xaf and the key in bytes 16 to 31. Then SA_UPDATE of all three with other filler in bytes 0 to 15, and traffic under the new keys.", "Every frame is sealed or opened under the key in bytes 16 to 31, before and after the update"
   ``top_transport_fragments``, "Tenants with the exception, bypass and drop defaults, each with an outbound transport SA (hard limit of three packets) and a tunnel SA. On each SA an IPv4 frame with MF set, an IPv6 frame with a fragment header and an IPv4 frame with a nonzero offset, then three whole packets.", "Fragments under a transport SA leave on host egress unchanged with ``EXC_OUTBOUND``, leave on network egress unchanged, or are dropped under ``DEFAULT``. They take no sequence number and no lifetime count, so the whole packets carry numbers 1 to 3 within the limit. Fragments under a tunnel SA are protected."
   ``top_lease_unusable``, "``SEQ_LEASE`` of 64. Tenant 6 passes three packets on inbound SA 9, is flushed and refills the SA by STATS_READ, then passes three more, is flushed again and refills it by SA_DELETE. The record of SA 7 is then left with valid byte 0, tenant byte 3 and ``seq_lease`` 1,000, and tenant 44 adds outbound SA 7 and sends three packets.", "No lease write reaches the record of SA 9. SA 7 gets exactly one lease write, of 65, and its packets leave with numbers 1 to 3."
   ``top_lease_unusable_error``, "As ``top_lease_unusable``, with every lease write to either record answered SLVERR after 400 cycles, except the write of 65 to SA 7", "As ``top_lease_unusable``, with no error response, no ``MEM_ERROR`` event and no expiry"
   ``top_update_lifetime``, "Host memory answers reads after 30 cycles and writes after 20. Tenant 57 sends 20 frames of 1,000 bytes on an outbound SA without limits, waits for ``STATUS.IDLE`` and is flushed. Four frames of 1,400 bytes miss, and 16 cycles after the fill read (31, 46 and 61 on three more SAs) SA_UPDATE sets a new key and a hard limit of 40 packets while six more frames arrive. Then 30 frames of 600 bytes.", "All 30 frames leave, and after a FLUSH the record counts no fewer packets than the 30 and no more than the 10 around the update besides"
   ``top_update_lifetime_random``, "As ``top_update_lifetime`` on 12 SAs with offsets of 0 to 64 cycles, reads after 20 to 120 cycles, writes after 10 to 60 and host ingress at 100 Gb/s", As ``top_update_lifetime``
   ``top_update_lifetime_sweep``, "As ``top_update_lifetime`` on 64 SAs with offsets of 0 to 63 cycles after the fill read. The sweep stops at the first round that fails, because its lost frames would hold up every later one.", As ``top_update_lifetime``
   ``top_transport6_ext_order``, "An outbound IPv6 transport SA and one with UDP encapsulation, on packets whose chains are (hop-by-hop, destination options, routing), (destination options, routing), (destination options, routing, destination options), (hop-by-hop, routing, destination options), (routing, destination options), (hop-by-hop, destination options), (destination options), (hop-by-hop), (routing) and (hop-by-hop, routing). The routing headers take types 0, 2 and 4 in turn, each with segments left.", "ESP, and the UDP header where there is one, follows the last hop-by-hop or routing header. A destination options header ahead of it stays in clear, and one after it is encrypted. The UDP checksum is taken over the final destination of the routing header."
   ``top_transport6_esp_placement``, "The first eight chains of ``top_transport6_ext_order`` with type 0 routing headers, and the UDP-encapsulated SA only on the chains without a routing header", "As ``top_transport6_ext_order``, without the UDP checksum behind a routing header"
   ``top_transport6_routing``, "Outbound IPv6 transport SAs with UDP encapsulation under the exception and the drop default, and one without it. Each sends TCP packets on four chains with a routing header of type 0, 2 or 4 with and without segments left, or of type 3 with segments left. Two more packets carry type 0 headers of 11 and 12 addresses, whose ports end 250 and 258 bytes into the frame.", "The UDP checksum is taken over the final destination. Under UDP encapsulation a type 3 header with segments left takes the tenant default and uses no sequence number or lifetime count, which hard limits of exactly the protected packets check. The SA without UDP encapsulation protects every packet, and the frame with ports past the parse window is dropped under ``WINDOW``."
   ``top_overlap_frame``, "One outbound frame of tenant 30 on SA 1,060 of tenant 31 while the record is in host memory (see `Overlapping tenant ranges`_)", "The frame is dropped under ``OWNERSHIP`` for tenant 30, the record keeps its settings and counters, and the owner's frames pass"
   ``top_overlap_stats_read``, "As ``top_overlap_frame``, with a STATS_READ of SA 1,060 by tenant 30 in place of the frame", "The command completes with ``OWNERSHIP`` and the record is unchanged"
   ``top_overlap_update``, "As ``top_overlap_stats_read``, with an SA_UPDATE that carries a new key", As ``top_overlap_stats_read``
   ``top_overlap_delete``, "As ``top_overlap_stats_read``, with an SA_DELETE", "As ``top_overlap_stats_read``, and the owner's frames after it pass"
   ``top_overlap_slow_fill``, "Reads after 600 cycles. A frame of tenant 30 on SA 1,060 starts its fill, and three frames of tenant 31 follow while the fill is outstanding.", "The first frame is dropped under ``OWNERSHIP`` and the owner's three frames pass"
   ``top_overlap_flush_other``, "Reads after 600 cycles. Two frames of tenant 31, one of tenant 30 and one more of tenant 31 on SA 1,060, then a FLUSH of tenant 30 once the engine is idle.", "The FLUSH completes with ``OK`` within 20,000 cycles and the owner's later frames pass"
   ``top_overlap_flush_owner``, "As ``top_overlap_flush_other``, with a FLUSH of tenant 31", "As ``top_overlap_flush_other``, and the record written back holds the model's counters and next sequence number"
   ``top_overlap_inbound``, "Reads after 600 cycles. Tenant 31 also owns inbound SA 1,070 inside tenant 30's range. Two groups mix its frames on both SAs with outbound frames of both tenants that name SA 1,070 and inbound frames of the SA that arrive for tenant 30.", "Outbound frames on SA 1,070 are ``OWNERSHIP`` for tenant 30 and ``SA_INVALID`` for tenant 31, the inbound frames of tenant 30 are ``UNKNOWN_SPI``, and after a FLUSH both records hold their keys, counters, window top and next number"
   ``top_overlap_random``, "Reads after 600 cycles. Tenants 30, 31 and 32, whose ranges share indices 1,080 to 1,099, own two outbound SAs and one inbound SA each there, and tenant 31 one more below 1,080. Ten groups of 10 to 16 frames of random tenants on random SAs, owned or not, and beside most groups a FLUSH of a tenant that sends nothing in it and one or two STATS_READs by random tenants.", "Every tenant counter after each group, the status of every command, the counters of each STATS_READ that completes with ``OK``, and every record that a FLUSH writes back"

Throughput tests
----------------

Every throughput test uses four tenants, each with one AES-256-GCM SA per
direction in tunnel mode over IPv4. One 200-byte packet per SA warms the
context cache, so every SA is cached before the measurement. The testbench
waits until the warm-up has left and ``STATUS.IDLE`` is set, then sends the
measured frames on both ports at once, in turn across the four SAs.

Frame sizes include the FCS, which the streams do not carry, so a 64-byte frame
is 60 bytes on the stream. Inbound sizes are those of the ESP frames on the
wire, rounded down to what the padding allows (a 128-byte inbound frame is 126
bytes). Every frame is counted as its stream length plus 24 bytes of FCS,
preamble and gap, the same unit in which the offered rate is set.

The rate of a direction is measured on its egress port. The window runs from
the ``tlast`` of the first measured frame to the ``tlast`` of the last, and
holds the input bytes of every measured frame after the first. Frames that
leave the engine are matched to their input frames by the scoreboard, so mixed
sizes are counted exactly. The log also prints the rate at which the ingress
port accepted the same frames.

Both ports offer 105 Gb/s in the 100 Gb/s tests. At an offered rate of exactly
100 Gb/s the measured rate cannot exceed the target, and the spread of
latency across the window leaves it up to 0.1 % short of it, so the test could
not pass without a tolerance. With 5 % more offered, a test passes only when
the engine carries at least 100 Gb/s in each direction at once, and a slower
engine shows its own rate. The 64-byte test offers line rate against its target
of 90 Gb/s.

The ``top_throughput_one_sa`` tests send the same frames through one tenant
with one SA in each direction, so that a single SA carries the whole rate and
its packets are spread over every lane. The scoreboard matches each frame
against the head of its SA's flow, so a frame out of order or a skipped or
repeated sequence number fails the test.

Every top-level run ends with one line per SA on its use of the lanes, taken
from the lane job and result handshakes. A job is held from the cycle its lane
takes it to the cycle its result is taken. While the SA has a job in a lane,
the line gives the average number of its jobs held and of lanes holding them,
the most lanes at once and the jobs each lane took. One more line per suite
gives the jobs each lane took of it. The lines are for information only, and
the verdict comes from the ports. Each job also samples the cover point
``lane_suite.order``, the suite of the job against that of the lane's job
before it.

The ChaCha20-Poly1305 throughput tests take the same frames and targets with
every SA of the new suite, because a lane spends the same cycles on a packet of
either suite. ``top_throughput_mixed_suites`` gives the SAs of tenants 1 and 3
ChaCha20-Poly1305, so the round robin over the tenants puts jobs of both suites
in every lane in turn.

``commit_one_sa_back_to_back`` holds the first of seven packets of one
outbound SA in its lane until the other six are written, 40 times over, and
checks that each of the six is released to network egress within two cycles of
its predecessor. The commit testbench also checks in every test that the
counter updates of each SA arrive in dispatch order.

Isolation test
--------------

``top_isolation_thrash`` has four well-behaved tenants, each with one
AES-256-GCM tunnel SA per direction. Their outbound SAs share a cache set with
the thrasher if the set is taken from the low bits of the SA index. A warm-up
packet per SA caches every context. Each tenant then offers 240 frames of 512
bytes in each direction at 15 Gb/s, first alone (baseline) and then again
beside a fifth tenant (thrashing). The thrasher has equal weight, so its share
of the outbound 100 Gb/s is 20 Gb/s, and it offers three times that, one frame
beside each frame of the others. Its 120 SAs lie 128 indices apart, and its
occupancy cap is four ways and its MSHR cap four. Its frames go round robin
over the SAs, so an SA comes back only after far more than four of its packets
have been accepted, and every packet misses even though most of its frames are
dropped under ``BUF_FULL`` (quota 24 pages). The test fails unless host memory
sees one context fill per thrashing packet that leaves. Host memory answers in
200 to 2,000 cycles during traffic, and in 20 to 80 cycles while the SAs are
added, to keep the run short.

The thrasher's sequence numbers depend on which of its frames were dropped at
ingress, so its frames are checked by SPI, tenant, length and gapless number,
and its counters against what left. Every other frame is checked byte for byte
as usual.

For each well-behaved tenant and direction the log prints, per phase, the
carried rate and the 99th-percentile first-beat latency, and then compares the
phases. The carried rate is the egress bytes of the tenant's frames whose last
beat falls in a window from 2,000 cycles after the phase's first frame is
offered to the offer of its last frame. Latency runs from the first input beat
offered to the first output beat.

.. csv-table:: Measured isolation (seed 1)
   :header: Tenant, Direction, Baseline (Gb/s), Thrashing (Gb/s), Loss (%), Baseline p99 (cycles), Thrashing p99 (cycles), Rise (cycles)
   :widths: 10, 12, 13, 13, 10, 14, 14, 14

   1, out, 15.82, 15.81, 0.06, 124, 156, 32
   1, in, 12.80, 12.79, 0.06, 167, 174, 7
   2, out, 15.82, 15.81, 0.06, 121, 156, 35
   2, in, 12.80, 12.79, 0.06, 167, 176, 9
   3, out, 15.89, 15.88, 0.06, 122, 157, 35
   3, in, 12.80, 12.85, -0.39, 174, 174, 0
   4, out, 15.82, 15.88, -0.39, 122, 160, 38
   4, in, 12.80, 12.79, 0.06, 167, 174, 7

The limits are a loss of 2 % and a rise of 256 cycles. The thrasher carried
106 of its 960 frames, each with a context fill of its own. A negative loss
means that a frame more ended inside the window. Inbound rates are lower
because the inbound frames are shorter.

``top_isolation_thrash_in`` moves the thrasher to network ingress. It sends
one ESP frame beside each frame pair of the others, so network ingress carries
twice the baseline load. Far fewer of its frames pass ingress, so it has 360
inbound SAs 32 indices apart, which keeps the return of an SA far beyond the
lines the thrasher can hold, in its four ways and in overflow lines.
Frames of the thrasher that are dropped at ingress leave gaps in its sequence
numbers but change no output bytes, so each decrypted frame of the thrasher
must equal a later frame of its SA, in order, byte for byte.

``top_isolation_miss_storm`` runs four thrashers beside the four cached
tenants, so all eight tenants have equal weight and a share of 12.5 Gb/s
each way. The cached tenants offer 12 Gb/s each per port, below their share.
Each thrasher offers 25 Gb/s outbound, twice its share: two frames of 534
bytes go beside each frame pair of the others, taking the thrashers in turn
and each thrasher's 120 SAs in turn. The SAs of every thrasher are 32 indices
apart, so with a set taken from the low bits of the index all four thrashers
meet in four sets. Each thrasher holds at most four ways and four MSHRs, and
an SA returns only after about 30 other packets of its thrasher have passed,
so every packet misses, and its victims are its own lines, which its outbound
packets have written. The test also fails unless host memory sees a
write-back of a context record during the storm. Host ingress and network ingress are each
paced at the baseline rate times the phase's bytes over the cached tenants'
bytes. ``top_isolation_miss_storm_deep`` gives each thrasher the default
buffer quota of 600 pages instead of 24, so that far more of its packets wait
on misses in the shared buffer. A thrasher can then hold about 200 of its
frames (three pages each), and two waiting packets of one SA would share a
fill, which the ports cannot tell from a hit. Each thrasher therefore has 480
SAs 8 indices apart and sends on each of them once, so every storm packet
needs a fill of its own.

``top_isolation_overflow`` runs six cached tenants at 12.5 Gb/s per port beside
a thrasher at its occupancy cap of four ways and a tenant with an occupancy cap
of zero. The thrasher uses each of its SAs once, so it misses on every packet
and its victims are its own ways or overflow lines. Every miss of the tenant
with a cap of zero needs an overflow line, because the specification's victim
order leaves it no way. Its frames are checked byte for byte, and each one must
leave within 10,000 cycles of its first input beat. That bound is the test's own
and allows five of the longest memory latencies. It stands for a fill that
never waits long for an overflow line. In ``top_isolation_overflow`` the
thrasher's packets leave soon after their fills, so it holds few lines at a
time. ``top_isolation_overflow_held`` limits the thrasher's token buckets to a third
of its share, below the rate at which its fills complete, so its filled
packets wait in its queue. Each of them pins a line of its
own, and once its four ways are pinned the thrasher's misses take overflow
lines and keep them until their packets leave.

``top_isolation_lease_stall`` and ``top_isolation_lease_end`` run seven
cached tenants at their share of 12.5 Gb/s per port, so that an eighth tenant
has an equal share. In ``top_isolation_lease_stall`` the eighth tenant sends
one 512-byte frame beside every 70 frames of the others, a tenth of its
share, on 120 SAs in turn, so each SA is used at most once in the phase and
every packet needs a context fill and the lease write that follows it. Host
memory answers writes, and with them the lease writes, after 200 to 2,000
cycles. In ``top_isolation_lease_end`` the eighth tenant sends
124-byte frames on one cached outbound SA, four beside every seven frame pairs
of the others, which is about its share. ``SEQ_LEASE`` is 64 and host memory
answers every write after 2,000 cycles, so the SA issues the 32 numbers after
a renewal is written in about 1,200 cycles and then reaches the end of its
lease before the renewal is answered. The cached tenants issue 32 numbers in about
4,700 cycles, so their renewals are answered in time. The testbench notes the
end of every lease write that host memory answers with OKAY, and every outbound
number that leaves must lie below the one last acknowledged for its SA. The
leased SA's frames are checked by SPI, tenant, length and gapless number,
because its frames may be refused at admission while it waits. The test fails
unless one of the last 16 numbers of an acknowledged lease leaves while a lease
write of the SA is unanswered, which shows that dispatch came to the lease end
with the renewal outstanding. The log also gives how close to the last number
the SA came.

Each figure below was measured by ``make test TESTS=<test>`` on seed 1.

.. csv-table:: Measured isolation of the other tests (seed 1)
   :header: Test, Largest loss (%), Largest p99 rise (cycles), Thrasher frames carried, Context fills, Write-backs
   :widths: 30, 14, 16, 14, 12, 14

   ``top_isolation_thrash_in``, 0.00, 6, 106, 106, 106
   ``top_isolation_miss_storm``, 0.07, 53, 546, 546, 546
   ``top_isolation_miss_storm_deep``, 0.07, 50, 680, 680, 680
   ``top_isolation_overflow``, 0.47, 44, 337, 457, 457
   ``top_isolation_overflow_held``, 0.47, 45, 220, 340, 340
   ``top_isolation_lease_stall``, 0.00, 15, 24, 24, 24
   ``top_isolation_lease_end``, 0.05, 82, none, none, none

Lifetime and event tests
------------------------

``top_seq_overflow`` starts three SAs near their last sequence number. After
SA_ADD, a FLUSH of the tenant writes their lines back, and the testbench then
writes the next number into ``seq_lease`` of each record in host memory, so the
next fill issues it. This stands in for the 2^32 packets that a real SA would
send. The reference model decides every outcome. A drop summary follows each
tenant's drops in order only where every drop is taken at classification
(``POLICY`` or ``DEFAULT``) in one direction, because later drops of different
SAs may pass one another. Elsewhere the summaries are compared as a total.

The tests with ``+event_order`` check the event ring more strictly than the
end-of-test check of the other tests. Records of one SA, and the null-SA
records of one tenant, must be the model's in order. A record whose write memory
refused is taken from the write data and matched in its place, and it counts as
lost. Records that are lost must equal the counts of the ``EVENTS_LOST`` records
and the ``EVENTS_LOST`` register. A refused ``EVENTS_LOST`` record is not itself
an event, so it is neither matched nor counted. A null-SA record carries ports
only for TCP, UDP and SCTP that are not fragments.

Host memory numbers the event slots from reset and notes each write and its
response. It fails a test when a slot is written past the room that the driver
has given, written again after an OKAY response or while its write is
outstanding, or written again after a refusal with anything but an
``EVENTS_LOST`` record. The driver fails a test when ``EVT_PROD`` covers a slot
without a record answered OKAY, and it overwrites each record it takes with a
type that no event has, so that a slot covered twice shows up.

Host memory checks every MSI write (``MSI_DATA`` in exactly the four bytes at
``MSI_ADDR``) and the coalescing rule over the run, on records in ring order as
``EVT_PROD`` may cover them. The covered records must split among the MSIs in
order so that every MSI has at least one record of its own, and fewer than
``EVT_COAL_COUNT`` only once the oldest of them has waited ``EVT_COAL_TIMER``
cycles. A record covered shortly before an MSI's handshake may fall to that MSI
or to the next one, because the MSI may have been decided before the record was
covered. Every record must be signalled within ``EVT_COAL_TIMER`` cycles of its
write, or as soon as the count is reached, or at once with a count of zero. A
record covered later than that is due when it is covered. Each bound, and
"shortly" above, allows 64 cycles for the write channel and the engine's own
pipeline, which the specification does not state.

Memory error tests
------------------

Host memory answers chosen accesses with SLVERR or DECERR. A test sets a rule
with an address range, reads or writes, a strobe pattern and a number of
bursts. The strobe pattern is any, full beats only, or partial beats, which
picks out lease and MSI writes. Every beat of a matching burst carries the
error, or a read rule names one beat, and data of a refused write is not
stored. A rule can hold its response back for a number of cycles. Every other access is answered OKAY with the usual latency and order.
An error on a context record is handed to the reference model as it is
answered: a fill read raises a ``MEM_ERROR`` event with access code 1, a lease
write expires the SA and raises access code 2, and a full write-back raises
access code 3 and blocks the SA index in the model. The model keeps a lease
expiry through SA_UPDATE, and takes a record in host memory to hold a valid SA
only once a FLUSH that the test issued has written it back with an OKAY
response. While the index is blocked, SA_ADD then completes with
``BAD_CONFIG`` until the test clears the record's valid byte.

In these tests tenants 1 and 2 send good traffic each way throughout, one frame
every 100 cycles (``+background_gap``), and the model checks every frame.
Tenant 3, and tenant 4 for FLUSH, take the errors in steps. A step sends a
group of its frames and waits until they have left and the tenant's counters
read by STATS_READ equal the model's. After each error the test checks that
``STATUS.MEM_ERROR`` is set and that a write of one clears it, and at the end
that every rule was used. The eviction step of ``top_mem_error_writes`` assumes
that SA indices 128 apart share a cache set, which the specification does not
state. After a failed write-back the test deletes the SA and takes ``OK`` or
``NO_SA``, because the record in host memory holds the SA only if an earlier
write-back stored it.

Host memory places write data by the beat-aligned address, as AXI4 does. In the
memory error tests, every outbound sequence number on network egress is checked
against the end of the last lease that host memory acknowledged for its SA, and
a burst whose address is not aligned to its 64-byte beat fails the test.

Overlapping tenant ranges
-------------------------

Tenants whose SA ranges overlap can both name an SA, and only the tenant of its
record owns it. In the directed top-level tests tenant 30 holds SA indices
1,000 to 1,099 and tenant 31 indices 1,050 to 1,149, and tenant 31 owns
outbound SA 1,060. Two frames of tenant 31 warm the SA and a FLUSH of tenant 31
writes its record back. Tenant 30 then sends its frame or command, and three
more frames of tenant 31 follow. Host memory answers reads after 20 to 60
cycles, or after 600 cycles where the test says so, so that frames of both
tenants meet one outstanding fill.

For every group of frames the generator counts the tenant counters of both
directions that the classification and dispatch rules give, and the status of
every command. After each group the model must give the same counts, and the
testbench reads every tenant counter with STATS_READ until it equals them, for
up to 60,000 cycles. A FLUSH must complete within 20,000 cycles, because an
idle tenant has only a few records to write. After tenant 30's step the record
of SA 1,060 must keep its settings, and its counters and window too where
tenant 30 sent a frame or a command. A record written back must hold the
generator's key, the model's counters and lifetime count, and the next
sequence number or window top.

The cache testbench gives tenant 31 the shared SAs, and tenant 30 names them
too. It checks the outcome of every packet (applied, ``OWNERSHIP`` or
``SA_INVALID``) against the tenant of the record, the order of the packets of
each SA, tenant and direction, and the number of reads of each record, and at
the end of each test every MSHR must be free. The cache checker requires one
leader per SA and one MSHR list per SA, tenant and direction at all times.

.. csv-table::
   :header: Test, Stimulus, Pass condition
   :widths: 24, 46, 30

   ``cache_owner_after_foreign``, "Tenant 30 fills one SA with a packet and locks and unlocks another, then the owner sends four packets on each", "Each record is read once, the owner's eight packets apply, and the packet and the lock of tenant 30 are ``OWNERSHIP``"
   ``cache_owner_merges_foreign_fill``, "A packet of tenant 30 starts a fill of 1,500 cycles, and three packets of the owner follow 200 cycles later", "One read, the owner's packets apply and tenant 30's is ``OWNERSHIP``"
   ``cache_foreign_merges_owner_fill``, "Three packets of tenant 30 during the owner's fill, then seven packets of both tenants in both directions during a second fill", "One read per SA, and every packet of tenant 30 is ``OWNERSHIP``"
   ``cache_follow_command_lock``, "The owner locks an SA for SA_UPDATE on a slow fill while both tenants send in both directions, before and after the update. The owner's packets are held at the output.", "The drain ends only after the owner's eight old-version packets, one read, and six ``OWNERSHIP`` drops for tenant 30"
   ``cache_lock_waits_ending_leader``, "A fill of tenant 30 with three owner packets behind it is held in the read stage, and the owner's lock arrives right behind it, then packets of both tenants meet the lock", "The lock waits for the leader's end and is never granted at it, one read, five packets applied and three ``OWNERSHIP``"
   ``cache_follow_invalid_record``, "Packets of both tenants in both directions during the fill of an invalid record, then one more packet", "Every list is dropped under ``SA_INVALID`` and the next packet reads the record again"
   ``cache_shared_sa_stress``, "Four tenants with overlapping ranges send 1,500 packets on twelve SAs of two sets, one record invalid, with two ways per set, slow memory and random locks of owners and non-owners", "Every outcome and lock status, at least one list started beside a leader, and each tenant sees packets applied and ``OWNERSHIP`` drops"
   ``cache_ending_leader_stream``, "Tenant 30 sends 3,000 packets back to back on a locked SA while the owner unlocks and locks it again", "The second lock is granted within 1,000 cycles while the stream still runs, one read, every stream packet ``OWNERSHIP``"
   ``cache_foreign_fill_no_seq_gap``, "Tenant 30 fills an outbound SA, which writes a lease, then a FLUSH of the owner and three owner packets", "One write-back, and the owner's fill leases from the same sequence number"
   ``cache_overflow_foreign_commands``, "Both tenants without ways, 60 rounds of locks by either tenant on six SAs with packets of both in both directions", "Locks of the owner get overflow lines, each round ends within 20,000 cycles, and every overflow line is free at the end"
   ``cache_follow_fill_error``, "A fill of tenant 30 answered with an error while packets of both tenants in both directions follow it, then two owner packets", "Every packet is dropped under ``SA_INVALID``, one ``MEM_ERROR`` event, no sequence or statistics write, and the next packets read the record again and apply"
   ``cache_update_inbound_followers``, "The owner locks an inbound SA, both tenants send three inbound packets, then SA_UPDATE with the owner's packets held at the output", "The drain ends only after the owner's three old-version packets, and tenant 30's three are ``OWNERSHIP``"

IPv6 routing headers and UDP checksums
--------------------------------------

The UDP checksum of an IPv6 packet is taken over the final destination of its
last routing header with segments left (RFC 8200 section 8.1). The parser
reads that address and passes the difference to the destination address as a
pseudo-header adjustment. It flags the routing header as unread when the type
is unknown or the address lies past the parse window. Such an outbound packet
takes the tenant default under a transport SA with UDP encapsulation.

.. csv-table::
   :header: Test, Stimulus, Pass condition
   :widths: 24, 46, 30

   ``parser_routes``, "400 frames, most of them IPv6 with a routing header of type 0, 2, 3 or 4 in one of four chains, with and without segments left, some with the last address past the parse window", "The unread flag and the adjustment of each result equal a reference computed from the frame bytes, whose final destination must match scapy's pseudo-header. At least one frame has an adjustment and one an unread header."
   ``parser_routes_stall``, "As ``parser_routes``, with 300 frames, input gaps and output stalls", As ``parser_routes``
   ``parser_padding``, "400 IPv4 and IPv6 frames whose IP packet ends inside the parse window, followed by non-zero Ethernet padding, with good, corrupted and zero UDP checksums and other protocols", "The verdict of each frame equals scapy's checksum over the IP length, and both good and failed checksums occur"
   ``esp_out_routes``, "Outbound transport SAs with UDP encapsulation on IPv6 packets with a routing header in one of four chains, sealed with scapy. The descriptor carries the adjustment that the generator computes from the packet bytes.", "Each output frame matches, with its UDP checksum over the final destination"
   ``dispatch_routes``, "As ``dispatch_fragments``, with unread routing headers on IPv6 packets and UDP encapsulation mixed over the tenants", "A packet with an unread header under a transport SA with UDP encapsulation takes the tenant default, and at least 40 do. At least 20 packets with an unread header on other SAs are protected."
   ``dispatch_no_seq_read``, "Outbound packets on slots of another tenant, of the inbound direction, deleted or invalid, and transport frames that take the tenant default, mixed with good packets, every failing slot 8 numbers from its lease end", "No sequencing read names a slot of a failing packet and no renewal starts, every good packet gets its read and its number, and every drop reason and host status is as the model gives"

Invariants
----------

.. csv-table::
   :header: Invariant, Where it is checked
   :widths: 40, 60

   "Every accepted packet leaves once or is counted under exactly one drop reason", "Scoreboard (no frame unmatched, none left over), tenant counters against the model, and sent plus dropped against accepted on the engine's own counters"
   "Per-SA output order matches input order", "Scoreboard: an egress frame that matches a later frame of its flow is an order error"
   "Outbound sequence numbers rise with no gaps", "Egress monitor: the ESP sequence number of each outbound SA is one above the previous"
   "The replay window never accepts a duplicate", "Scoreboard: a sequence number delivered twice on one SA is an error"
   "No lane uses another tenant's context", "``top_mixed``: another tenant's SPI is ``UNKNOWN_SPI`` and another tenant's SA index is ``OWNERSHIP``, with that SA's numbers still gapless. In every top-level test the bound checker ``mcx_isolation_lane_chk`` checks that each job a lane takes carries the keys of the context read for its own packet, and that this context belongs to the packet's tenant."
   "Ports are quiet in reset", "Every cycle of reset after the first: every stream, AXI4 and AXI4-Lite valid and ready output is known (``$isunknown``) and low"
   "Ingress closed until enabled", "Every cycle: no ingress ``tready`` before ``CONTROL.ENABLE``"
   "AXI4 burst rules", "Host memory: size 6, INCR, no 4 KiB crossing, ``wlast`` on the last beat"

Requirements and tests
----------------------

Unit tests are named by their lines in ``dv/<unit>/tests.list``.

.. csv-table::
   :header: Requirement, Top-level tests, Unit tests
   :widths: 34, 30, 36

   "AES-GCM-128/256 and GMAC", "``top_mixed``, ``top_lengths``", "``lane_gcm_lengths``, ``lane_gmac_lengths``, ``cmd_key_hpow``, ``esp_out_all``, ``esp_in_all``"
   "Tunnel and transport, IPv4 and IPv6, UDP encapsulation", "``top_mixed``, ``top_lengths``", "``parser_mix``, ``esp_out_all``, ``esp_in_all``"
   "Random inbound IVs", "``top_smoke_inbound``, ``top_mixed``", "``esp_in_all``"
   "Policy, bypass, null SA event, tenant defaults", "``top_mixed``, ``top_events``", "``classify_random``, ``classify_event_loss``"
   "Unknown SPI, destination mismatch, ICV, padding, replay", ``top_mixed``, "``spi_directed``, ``esp_in_errors``, ``seq_replay_never_dup``, ``dispatch_drops``"
   "Malformed, truncated and bad-checksum frames", "``top_mixed``, ``top_parser_edges``", "``parser_mix``, ``parser_abort_reset``, ``parser_padding``"
   "Ownership error changes nothing", "``top_mixed``, ``top_command_status``", ``cmd_ownership``
   "Per-SA order and gapless numbers", "every top-level test", "``commit_random``, ``commit_short_overtake``, ``mshr_splice_order``, ``pending_retry_order``, ``pending_retry_cap``"
   "Replay window never accepts a duplicate", "``top_mixed``, ``top_icv_fail_after_later``", "``seq_replay_never_dup``, ``seq_replay_non_esn``, ``seq_back_to_back``"
   "Rekey or delete while three lanes hold the SA", "``top_rekey_three_lanes``, ``top_delete_inflight``, ``top_inbound_commands_lanes``", "``cmd_hitless``, ``cache_update_drain``"
   "ESN low half wrapping with the window across the wrap", ``top_esn_wrap``, ``seq_esn_wrap_window_straddle``
   "Sequence overflow on a non-ESN SA forces hard expiry", ``top_seq_overflow``, ``seq_overflow_non_esn``
   "Payloads 0 to 15 bytes past a block boundary, 9,216-byte jumbos", ``top_lengths``, "``lane_gcm_lengths``, ``lane_jumbo``, ``esp_out_lengths``, ``esp_in_jumbo``, ``parser_jumbo``"
   "ICV failure after a later packet verified", ``top_icv_fail_after_later``, ``commit_icv_fail_after_later_verified``
   "Reset in mid-traffic and an access in the first cycle after", "``top_reset_mid_traffic``, ``top_reset_open_frames``", "``buf_reset``, ``cache_reset_mid_traffic``, ``axi_master_reset``, ``cmd_reset``, ``seq_reset_mid_traffic``, ``stats_reset_mid_traffic``, ``life_reset_any_state``, ``reset_mid_traffic``, ``lane_reset_traffic``"
   "Epoch rule", ``top_reset_mid_traffic``, ``cache_wrong_epoch``
   "Lifetimes and their events", "``top_lifetimes``, ``top_seq_overflow``", "``life_hard_exact``, ``life_inbound_forged``"
   "Event ring, coalescing and MSI", "``top_events``, ``top_event_ring_full``, and every top-level test at its end", "``drop_summary``, ``evt_ring_full``, ``evt_coal_count``, ``evt_coal_timer``"
   "Memory errors on command fetches, completions, events and MSIs", "``top_mem_error_command``, ``top_mem_error_writes``, ``top_mem_error_events``", "``cmd_mem_errors``, ``evt_mem_errors``, ``evt_fail_one``, ``evt_fail_rewrite``, ``evt_fail_two``, ``evt_fail_stuck``, ``evt_fail_ring_full``, ``evt_fail_msi``, ``evt_fail_all``, ``axi_master_errors``, ``axi_regs``"
   "100 Gb/s each way for 128 to 9,216 bytes and IMIX", "``top_throughput_128``, ``top_throughput_1500``, ``top_throughput_9216``, ``top_throughput_imix``, and the same on one SA each way (``top_throughput_one_sa_128``, ``top_throughput_one_sa_1500``, ``top_throughput_one_sa_9216``, ``top_throughput_one_sa_imix``)", ``commit_one_sa_back_to_back``
   "90 % of line rate for 64-byte outbound frames", "``top_throughput_64_out``, ``top_throughput_one_sa_64_out``", ``commit_one_sa_back_to_back``
   "Weighted fairness within one quantum plus 9,216 bytes", "``top_fairness_weights``, ``top_fairness_weights_paced``, ``top_fairness_two_way``, ``top_fairness_two_way_held``, ``top_fairness_two_way_sized``", "``drr_weights_eight``, ``drr_progress_bound``, ``drr_two_way_congested``, ``drr_two_way_alternate``, ``drr_esp_growth``, ``drr_debt_carry``"
   "Thrashing tenant isolation", "``top_isolation_thrash``, ``top_isolation_thrash_in``, ``top_isolation_miss_storm``, ``top_isolation_miss_storm_deep``, ``top_isolation_overflow``, ``top_isolation_overflow_held``, ``top_isolation_lease_stall``, ``top_isolation_lease_end``", "``cache_occupancy_cap``, ``cache_pinned_set_add``, ``cache_miss_storm``, ``cache_overflow_cap``"
   "FLUSH with packets queued in both directions", ``top_flush_two_way``, "``flush_tenant``, ``cmd_stats_flush``"
   "Buffer quota per tenant", ``top_buf_full_in``, "``buf_quota``, ``buf_saturate``"
   "Shared and split buffer minimums (``buf_min_split``)", ``top_fairness_two_way_sized``, "``buf_shared_min``, ``buf_half_split``, ``buf_minimums``"
   "Memory errors on context fills and write-backs", "``top_mem_error_fill``, ``top_mem_error_command``, ``top_mem_error_writes``", "``cache_fill_error``, ``cache_fill_error_command``, ``cache_writeback_error``"
   "Blocked SAs after a failed write-back", "``top_mem_error_writeback``, ``top_mem_error_delete_wb``", none
   "Memory errors on lease writes", "``top_mem_error_lease``, ``top_mem_error_lease_evict``", "``seq_lease_error_fill``, ``seq_lease_error_renew``"
   "No packet waits at dispatch for a lease write", "``top_isolation_lease_stall``, ``top_isolation_lease_end``", "``lease_fill_hold``, ``lease_end_full_rate``, ``lease_hold_empty_splice``, ``seq_lease_two_fills``"
   "First-beat latency of 96 cycles", "``top_latency_1500``, ``top_latency_1500_chacha`` (known-fail)", none
   "ChaCha20-Poly1305 in every mode, both directions, random IVs and forged tags", "``top_smoke_chacha_outbound``, ``top_smoke_chacha_inbound``, ``top_modes_chacha``, ``top_mixed_chacha``, ``top_lengths_chacha``", "``lane_chacha_gen_rfc``, ``lane_chacha_gen_random``, ``lane_poly1305_rfc``, ``lane_poly1305_random``, ``lane_chacha_core_lengths``, ``lane_chacha_core_jumbo``, ``esp_chacha_out``, ``esp_chacha_in``, ``cmd_chacha``"
   "Both suites in one lane in any order", "``top_mixed_suites``, ``top_throughput_mixed_suites``, ``top_reset_mid_traffic_suites``", "``lane_suites_orders``, ``lane_suites_lengths``, ``lane_suites_random``, ``lane_suites_reset_aes``, ``lane_suites_reset_chacha``"
   "The mission's corner cases on a ChaCha20-Poly1305 SA", "``top_rekey_three_lanes_chacha``, ``top_delete_inflight_chacha``, ``top_esn_wrap_chacha``, ``top_seq_overflow_chacha``, ``top_icv_fail_after_later_chacha``, ``top_inbound_commands_lanes_chacha``", "``cmd_chacha_mix``, ``cmd_chacha_reset``"
   "100 Gb/s each way and 90 % at 64 bytes with ChaCha20-Poly1305", "``top_throughput_chacha_128``, ``top_throughput_chacha_1500``, ``top_throughput_chacha_9216``, ``top_throughput_chacha_imix``, ``top_throughput_chacha_64_out`` and the ``top_throughput_chacha_one_sa_`` tests", "``lane_chacha_core_burst``, ``lane_poly1305_stream``"
   "Cut-through egress never underruns a MAC FIFO started at the specified threshold", "``top_cut_through_9216``, ``top_cut_through_9216_chacha``", none
   "A renewal is never kept out of the lease write queue, and an SA at its lease end waits alone", "``top_isolation_lease_queue``, ``top_isolation_lease_queue_16``", "``seq_lease_renewal_first``, ``lease_end_two_sas``, ``lease_end_random``, ``lease_end_holds_full``"
   "AES-128 key from bytes 16 to 31 of the command's key field", ``top_aes128_key``, ``cmd_aes128_key``
   "An IP fragment under a transport SA takes the tenant default at dispatch", ``top_transport_fragments``, "``dispatch_fragments``, ``classify_padded``"
   "IPv6 transport ESP after the last hop-by-hop or routing header", "``top_transport6_esp_placement``, ``top_transport6_ext_order``", "``parser_chains``, ``parser_chains_stall``, ``esp_out_routes``"
   "UDP checksum over the final destination of a routing header", "``top_transport6_ext_order``, ``top_transport6_routing``", "``parser_routes``, ``parser_routes_stall``, ``esp_out_routes``, ``dispatch_routes``"
   "SA shared by overlapping tenant ranges (ownership per packet and command, one miss list per tenant and direction, FLUSH of either tenant)", "``top_overlap_frame``, ``top_overlap_stats_read``, ``top_overlap_update``, ``top_overlap_delete``, ``top_overlap_slow_fill``, ``top_overlap_flush_other``, ``top_overlap_flush_owner``, ``top_overlap_inbound``, ``top_overlap_random``", "``cache_owner_after_foreign``, ``cache_owner_merges_foreign_fill``, ``cache_foreign_merges_owner_fill``, ``cache_follow_command_lock``, ``cache_lock_waits_ending_leader``, ``cache_follow_invalid_record``, ``cache_shared_sa_stress``, ``cache_ending_leader_stream``, ``cache_foreign_fill_no_seq_gap``, ``cache_overflow_foreign_commands``, ``cache_follow_fill_error``, ``cache_update_inbound_followers``"
   "A fill writes a lease only into a usable outbound record", "``top_lease_unusable``, ``top_lease_unusable_error``, and the lease write check of every top-level test", "``cache_lease_inbound``, ``cache_lease_add_over_invalid``, ``cache_lease_unusable``, ``cache_lease_outbound``"
   "SA_UPDATE clears the lifetime counts beside packets in dispatch", "``top_update_lifetime``, ``top_update_lifetime_random``, ``top_update_lifetime_sweep``", ``life_update_race``

Design review rows covered at the top level: DR-01 (``top_smoke_inbound``),
DR-02 (``top_latency_1500``), DR-03 (``top_mixed`` seals IPv6 UDP-encapsulated
frames both ways and scapy checks the UDP checksum, ``top_parser_edges`` sends
wrong and zero inbound checksums), DR-07 (``top_isolation_thrash``,
``top_isolation_thrash_in`` and the two miss storms), DR-08
(``top_inbound_commands_lanes``), DR-11 and DR-13 (``top_reset_mid_traffic``),
DR-15 (``top_fairness_two_way``), DR-17 (``top_reset_mid_traffic`` and
``top_reset_open_frames`` reset inside frames, ``top_mixed`` truncates frames
with ``sof``), DR-25 (``top_flush_two_way``), DR-34 (``top_mem_error_writeback``
and ``top_mem_error_delete_wb``), DR-35 (``top_mem_error_lease_evict``), DR-39
(``top_isolation_lease_stall`` and ``top_isolation_lease_end``) and DR-40
(``top_isolation_overflow`` and ``top_isolation_overflow_held``).

Cover points
------------

The cover points are covergroups of the top-level testbench
(``dv/top/tb_top_cover_pkg.sv``). Frames, statuses and completions are sampled
where the testbench sees them at the ports. Ingress and drop reasons are
sampled from the reference model's decision for each frame, and for the frames
of a loose tenant (see `Isolation test`_) from the ingress counters at the end.
The simulator gives no per-bin counts through the covergroup API, so the
testbench also counts every bin by name in the same sample call.

When you give a run ``+cover_out=PATH``, the testbench writes one line per
planned bin to ``PATH`` at the end of the test, hit or not, for example::

    cover delivered_out.suite.gcm256 41

.. csv-table::
   :header: Group, Point, Bins, Sampled on, Expected from
   :widths: 14, 12, 30, 24, 20

   "``delivered_out``, ``delivered_in``", ``suite``, "``gcm128``, ``gcm256``, ``gmac128``, ``gmac256``, ``chacha``", "Every protected frame matched on network egress (out) or with status ``DECRYPTED`` on host egress (in)", "``top_mixed``, ``top_lengths``, ``top_mixed_chacha`` (``chacha``)"
   , ``mode``, "``tunnel4``, ``tunnel6``, ``transport``", As above, As above
   , ``outer``, "``ipv4``, ``ipv6``", As above, As above
   , ``udp``, "``off``, ``on``", As above, As above
   , ``vlan_tags``, "``zero``, ``one``, ``two``", As above, "``top_mixed``, ``top_parser_edges``"
   , ``inner_mod16``, "``r0`` to ``r15``, the bytes the lane encrypts before padding modulo 16 (the inner IP packet in tunnel mode, the IP payload in transport mode)", As above, ``top_lengths``
   ``ingress_out``, ``reason``, "``ok``, ``mac_error``, ``malformed``, ``window``, ``ipv4_csum``, ``buf_full``", Every frame that ends on host ingress, "``top_mixed``, ``top_isolation_thrash`` (``buf_full``), ``top_parser_edges`` (``window``)"
   ``ingress_in``, ``reason``, "The same and ``udp_csum``", Every frame that ends on network ingress, "``top_mixed``, ``top_parser_edges``, ``top_buf_full_in``"
   ``drop_out``, ``reason``, "``policy``, ``default``, ``ownership``, ``sa_invalid``, ``hard_life``, ``seq_overflow``, ``flushed``", Every outbound drop, "``top_mixed``, ``top_delete_inflight``, ``top_lifetimes``, ``top_seq_overflow``, ``top_flush_two_way``"
   ``drop_in``, ``reason``, "``default``, ``unknown_spi``, ``dst_mismatch``, ``sa_invalid``, ``hard_life``, ``replay``, ``icv``, ``padding``, ``flushed``", Every inbound drop, "``top_mixed``, ``top_lifetimes``, ``top_flush_two_way``"
   ``host_status``, ``status``, "``decrypted``, ``bypass``, ``exc_null_sa``, ``exc_non_esp``, ``exc_ike``, ``exc_outbound``", Every frame on host egress, "``top_mixed``, ``top_events``, ``top_parser_edges`` (``exc_ike``)"
   ``reset_open``, ``port``, "``host_in``, ``net_in``, ``net_out``, ``host_out``", A port with a frame open when ``rst_n`` falls, "``top_reset_mid_traffic``, ``top_reset_open_frames``"
   ``net_out_frame``, ``kind``, "``stored_free``, ``stored_held``, ``cut_through_free``, ``cut_through_held``", "Every frame on network egress. It is cut-through when ``tvalid`` drops inside it, and held when ``tready`` is low on a valid beat.", "``top_mixed``, ``top_lengths``"
   ``lane_suite``, ``order``, "``aes_after_aes``, ``chacha_after_aes``, ``aes_after_chacha``, ``chacha_after_chacha``", "Every job a lane takes after its first, against the suite of the lane's job before it", "``top_mixed_suites``, ``top_throughput_mixed_suites``"
   ``command``, ``opcode_status``, "``<opcode>_<status>`` for each status the opcode can return (listed below), and ``other_bad_opcode``", Every completion, "``top_command_status``, and every test for ``sa_add_ok``, ``tenant_set_ok`` and ``stats_read_ok``"
   ``mem_error``, ``access``, "``fill_out``, ``lease_out``, ``write_back_out``, ``fill_in``, ``write_back_in``", "Every error response on a context record, by the SA's direction", "``top_mem_error_fill``, ``top_mem_error_lease``, ``top_mem_error_writes``, ``top_mem_error_writeback``"
   ``blocked``, ``request``, "``packet_out``, ``packet_in``, ``sa_update``, ``stats_read``, ``sa_delete``, ``sa_add_bad_config``, ``sa_add_ok``", "Every request on a blocked SA index that the model decides", "``top_mem_error_writeback``, ``top_mem_error_delete_wb``"
   ``lease_expiry``, ``kept``, "``sa_update``, ``refill``", "SA_UPDATE of an SA expired on a lease error, and its packets after FLUSH", ``top_mem_error_lease_evict``

Outbound UDP checksums are never checked, so ``ingress_out`` has no
``udp_csum`` bin. ``drop_out`` leaves out the reasons that only an inbound
packet can have, and ``drop_in`` leaves out ``policy``, ``ownership`` and
``seq_overflow``. The command bins are:

* NOP: ``ok``, ``mem_error``,
* SA_ADD: ``ok``, ``ownership``, ``table_full``, ``dup_spi``, ``bad_field``,
  ``bad_config``, ``mem_error``,
* SA_UPDATE, SA_DELETE and STATS_READ: ``ok``, ``ownership``, ``bad_field``,
  ``no_sa``, ``mem_error``,
* TENANT_SET: ``ok``, ``bad_field``, ``bad_config``, ``mem_error``,
* FLUSH: ``ok``, ``bad_field``, ``mem_error``.

``UNSUPPORTED`` has no bin, because this build names no request that it
leaves out.

With every test in ``dv/top/tests.list``, the planned bins are hit except
``sa_add_table_full``, because no test fills both buckets of an SPI.
``top_mem_error_command`` hits every ``mem_error`` bin, ``top_mem_error_fill``
hits ``drop_in.reason.sa_invalid``, and the directed tests of the table above
hit the others that the earlier tests missed. The ``blocked`` and
``lease_expiry`` bins and ``mem_error.access.write_back_in`` are hit only by
the tests of blocked SAs and lease expiry, so they stay unhit while those tests
are marked ``known-fail``, which coverage leaves out.

Readings of the specification
-----------------------------

Where the specification left a choice, the testbench takes the following
reading.

* Frames carry no Ethernet padding, because bypass frames are sent unchanged
  while bytes past the IP length are not sent on.
* Outputs are checked as quiet from the second cycle of a reset, because a
  synchronous reset reaches registered outputs at its first edge.
* SA_ADD on an index whose record has an old epoch succeeds, because such a
  record is invalid.
* Tenant counters of a direction include that direction's frames delivered as
  exceptions to host egress.
* An outbound packet may reach its hard limit exactly and is sent. Only a
  packet that would pass it is dropped.
* An inbound IKE frame under the bypass default is delivered with status
  ``BYPASS``.
* The outbound fragment test of a transport SA comes after the ``OWNERSHIP``
  and ``SA_INVALID`` checks of dispatch. No test depends on it yet.
* Latency is counted from the edge at which the first input beat is first
  offered, and the figure from its acceptance is printed beside it.
* A hitless command is taken as starting at its doorbell. An outbound packet
  admitted between the doorbell and the observed completion may carry either
  key, and no packet of a deleted SA is sent in that interval, because its
  outcome would be free. The testbench cannot see the moment of the swap.
* The sent counters are charged at commit, so a STATS_READ after a hitless
  command must count every packet admitted before its doorbell. This is the
  only view of "the completion follows the last old-version commit" at the
  ports.
* SA_UPDATE writes zero into the fields it keeps (flags, suite and mode,
  window and SPI), which are reserved for that opcode.
* Every ESN case waits for the first commit of its SA, because the high half
  is inferred at dispatch and a packet near 2^32 dispatched against a window
  top of 0 is a replay.
* Inbound fairness is metered in ESP frame bytes, because inbound DRR charges
  the frame length. The testbench charges each decrypted beat as it leaves
  host egress and adds the bytes that decryption removed at ``tlast``.
* A token bucket that holds exactly zero is not negative, so a queue with a
  burst of zero dispatches one packet and then waits. Packets waiting in a
  DRR queue have passed lookup, so FLUSH counts them per SA as well.
* An inbound SA_DELETE or SA_UPDATE is issued only once at least three
  packets of the SA are accepted and not yet delivered. The ports cannot show
  whether they sit in lanes or in the queue, so long packets (7,000 to 8,800
  bytes, over 400 cycles in a lane) at 200 Gb/s are used, against an inbound
  in-flight limit of 32 KiB.
* The bytes of a frame cut by reset that a sender still offers afterwards
  carry no ``sof``. They are discarded once ``CONTROL.ENABLE`` is set, and no
  ingress counter counts them.
* SA_UPDATE and STATS_READ of a blocked SA read no record, because the
  blocked-SA table lets only SA_DELETE and SA_ADD run as usual. STATS_READ of an SA that
  is both deleted and blocked completes with ``MEM_ERROR`` and not ``NO_SA``.
* An SA_ADD that completes with ``BAD_CONFIG`` on a blocked index leaves the
  index blocked, so the packets after it are still ``SA_INVALID``.

State
-----

The table gives the state of the lines of ``dv/top/tests.list`` in the CI run
of commit ``275d6ac``. The seed is the test seed. The testbench draws the
generator seed from it, and that seed names the case file (seed 1 gives case
777313, seed 2 gives 365454, seed 3 gives 709537).

.. csv-table::
   :header: Test, Seeds, State, Failure
   :widths: 24, 10, 12, 54

   ``top_smoke_outbound``, "1, 2", passing,
   ``top_smoke_inbound``, "1, 2", passing,
   ``top_mixed``, "1, 2, 3", passing,
   ``top_lengths``, 1, passing,
   ``top_icv_fail_after_later``, "1, 2", passing,
   ``top_reset_mid_traffic``, "1, 2, 3", passing,
   ``top_latency_1500``, "1, 2", passing, "Worst 91 cycles (86 to 91)."
   ``top_throughput_1500``, 1, passing,
   ``top_throughput_128``, 1, passing,
   ``top_throughput_9216``, 1, passing,
   ``top_throughput_imix``, 1, passing,
   ``top_throughput_64_out``, 1, passing,
   ``top_rekey_three_lanes``, "1, 2", passing,
   ``top_delete_inflight``, "1, 2", passing,
   ``top_esn_wrap``, "1, 2", passing,
   ``top_fairness_weights``, 1, known-fail, "The engine carries the whole 154 Gb/s offered, so no queue is backlogged and DRR never acts. The largest deviation is 20,243 bytes (tenant 7, bound 17,408), the ESP growth of its short frames."
   ``top_fairness_weights_paced``, 1, passing,
   ``top_isolation_thrash``, 1, passing,
   ``top_seq_overflow``, "1, 2", passing,
   ``top_lifetimes``, "1, 2", passing,
   ``top_events``, "1, 2", passing,
   ``top_event_ring_full``, "1, 2", passing,
   ``top_command_status``, 1, passing,
   ``top_isolation_thrash_in``, 1, passing,
   ``top_isolation_miss_storm``, 1, passing,
   ``top_isolation_miss_storm_deep``, 1, passing,
   ``top_isolation_overflow``, 1, passing, "Tenant 8: 120 of 120 frames left, p99 latency 5,494 cycles, largest 5,879."
   ``top_isolation_overflow_held``, 1, passing, "Tenant 8: 120 of 120 frames left, p99 latency 5,869 cycles, largest 6,000."
   ``top_isolation_lease_stall``, 1, passing,
   ``top_isolation_lease_end``, 1, passing,
   ``top_fairness_two_way``, 1, known-fail, "Tenants with 9,216-byte frames fall short of their share by up to 43,676 bytes (tenant 6 inbound, bound 13,312), because the default minimum of 96 pages is below the sizing rule and their queues run dry while the shared buffer is full. See the fairness tests below."
   ``top_fairness_two_way_held``, 1, known-fail, "Tenant 8 (weight 8, 1,518-byte frames) falls short of its outbound share by 125,841 bytes and tenant 7 by 89,677 (bound 17,408), while tenant 6 (weight 4, 9,216-byte frames) exceeds its share by 81,471 bytes (bound 13,312). Its minimums for the weight-8 tenants are below the sizing rule."
   ``top_fairness_two_way_sized``, 1, passing, "Largest deviation 3,829 bytes outbound (tenant 4) and 6,505 inbound (tenant 6), bound 17,408."
   ``top_inbound_commands_lanes``, "1, 2", passing,
   ``top_flush_two_way``, "1, 2", passing,
   ``top_parser_edges``, "1, 2", passing,
   ``top_buf_full_in``, "1, 2", passing,
   ``top_reset_open_frames``, "1, 2", passing,
   ``top_throughput_one_sa_128``, 1, passing,
   ``top_throughput_one_sa_1500``, 1, passing,
   ``top_throughput_one_sa_9216``, 1, passing,
   ``top_throughput_one_sa_imix``, 1, passing,
   ``top_throughput_one_sa_64_out``, 1, passing,
   ``top_reset_four_state``, 1, passing,
   ``top_mem_error_fill``, "1, 2", passing,
   ``top_mem_error_command``, "1, 2", passing,
   ``top_mem_error_writes``, "1, 2", passing,
   ``top_mem_error_lease``, "1, 2", passing,
   ``top_mem_error_writeback``, "1, 2", passing,
   ``top_mem_error_delete_wb``, "1, 2", passing,
   ``top_mem_error_lease_evict``, "1, 2", passing,
   ``top_mem_error_events``, "1, 2", passing,
   ``top_isolation_lease_queue``, 1, passing,
   ``top_isolation_lease_queue_16``, 1, passing,
   ``top_cut_through_9216``, 1, passing,
   ``top_cut_through_9216_chacha``, 1, passing,
   ``top_smoke_chacha_outbound``, "1, 2", passing,
   ``top_smoke_chacha_inbound``, "1, 2", passing,
   ``top_modes_chacha``, "1, 2", passing,
   ``top_mixed_chacha``, "1, 2", passing,
   ``top_mixed_suites``, "1, 2", passing,
   ``top_lengths_chacha``, 1, passing,
   ``top_icv_fail_after_later_chacha``, "1, 2", passing,
   ``top_rekey_three_lanes_chacha``, "1, 2", passing,
   ``top_delete_inflight_chacha``, "1, 2", passing,
   ``top_esn_wrap_chacha``, "1, 2", passing,
   ``top_seq_overflow_chacha``, "1, 2", passing,
   ``top_lifetimes_chacha``, "1, 2", passing,
   ``top_inbound_commands_lanes_chacha``, "1, 2", passing,
   ``top_flush_two_way_chacha``, "1, 2", passing,
   ``top_reset_mid_traffic_suites``, "1, 2", passing,
   ``top_latency_1500_chacha``, "1, 2", known-fail, "The first output beat leaves up to 118 cycles after the first input beat (113 to 118), against 96."
   ``top_throughput_chacha_128``, 1, passing,
   ``top_throughput_chacha_1500``, 1, passing,
   ``top_throughput_chacha_9216``, 1, passing,
   ``top_throughput_chacha_imix``, 1, passing,
   ``top_throughput_chacha_64_out``, 1, passing,
   ``top_throughput_chacha_one_sa_128``, 1, passing,
   ``top_throughput_chacha_one_sa_1500``, 1, passing,
   ``top_throughput_chacha_one_sa_9216``, 1, passing,
   ``top_throughput_chacha_one_sa_imix``, 1, passing,
   ``top_throughput_chacha_one_sa_64_out``, 1, passing,
   ``top_throughput_mixed_suites``, 1, passing,
   ``top_aes128_key``, "1, 2", passing,
   ``top_transport_fragments``, "1, 2", passing,
   ``top_lease_unusable``, "1, 2", passing,
   ``top_lease_unusable_error``, "1, 2", passing,
   ``top_update_lifetime``, 1, passing, "These four offsets do not meet a dispatch write in this testbench, so the test guards the case without reaching the race. ``top_update_lifetime_sweep`` reaches it."
   ``top_update_lifetime_random``, "1, 2, 3", passing,
   ``top_update_lifetime_sweep``, 1, passing,
   ``top_transport6_esp_placement``, "1, 2", passing,
   ``top_transport6_ext_order``, "1, 2", passing,
   ``top_transport6_routing``, "1, 2", passing,
   ``top_overlap_frame``, "1, 2", passing,
   ``top_overlap_stats_read``, "1, 2", passing,
   ``top_overlap_update``, "1, 2", passing,
   ``top_overlap_delete``, "1, 2", passing,
   ``top_overlap_slow_fill``, "1, 2", passing,
   ``top_overlap_flush_other``, "1, 2", passing,
   ``top_overlap_flush_owner``, "1, 2", passing,
   ``top_overlap_inbound``, "1, 2", passing,
   ``top_overlap_random``, "1, 2", passing,

The rows of ``top_latency_1500`` and ``top_latency_1500_chacha`` come from
``make test TESTS=top_latency_1500,top_latency_1500_chacha
SEEDS=1,2,3,4,5,6,7,8`` on commit ``43488eb``, and every seed gave the same
worst figure.

The top-level tests named by ``COVERAGE_TOP_TESTS`` in the ``Makefile`` also
run in Verilator, on their first seed, for the line and branch coverage of
``rtl/top`` (``coverage.rst``). The others run in the simulator only. ``make test``
gives every run of a top-level test ``+cover_out`` (see `Cover points`_), and
the run writes its cover points to ``cover.txt`` in its folder under
``build/test``. ``make coverage`` merges those of every seed of every test that
is not marked ``known-fail``, so in ``make ci`` the top-level tests run once.
A run that is missing, or older than its file list, testbench folder or test
list, is run again by ``make coverage`` itself, and fails
``make coverage-report``, which runs nothing. A run that failed, or that
passed without its cover output, fails both. Each throughput test
has run on seed 1 only.

.. csv-table:: Measured throughput (seed 1)
   :header: Test, Offered (Gb/s), Outbound (Gb/s), Inbound (Gb/s), Target (Gb/s)
   :widths: 28, 16, 18, 18, 20

   ``top_throughput_128``, 105, 104.89, 104.72, 100
   ``top_throughput_1500``, 105, 104.97, 104.96, 100
   ``top_throughput_9216``, 105, 104.79, 104.82, 100
   ``top_throughput_imix``, 105, 104.64, 104.91, 100
   ``top_throughput_64_out``, 100, 99.85, "no traffic", 90
   ``top_throughput_one_sa_128``, 105, 105.04, 104.93, 100
   ``top_throughput_one_sa_1500``, 105, 105.01, 105.00, 100
   ``top_throughput_one_sa_9216``, 105, 104.79, 104.83, 100
   ``top_throughput_one_sa_imix``, 105, 104.76, 104.64, 100
   ``top_throughput_one_sa_64_out``, 100, 100.00, "no traffic", 90

Each one-SA test reports its lane use. The jobs of the SA spread over the lanes
as the table shows, because a lane takes a new job only while its queued work
is under 64 blocks. A 9,216-byte packet therefore has a lane to itself, and
about two of them are in the lanes at once in each direction.

.. csv-table:: Lane use of the one SA, while it has a job in a lane (seed 1)
   :header: Test, Outbound jobs on lanes, Inbound jobs on lanes, Most lanes out and in
   :widths: 28, 24, 24, 24

   ``top_throughput_one_sa_128``, 11.32 on 5.47, 9.93 on 5.30, "6, 6"
   ``top_throughput_one_sa_1500``, 2.67 on 2.67, 2.55 on 2.55, "3, 3"
   ``top_throughput_one_sa_9216``, 2.20 on 2.20, 2.25 on 2.25, "3, 3"
   ``top_throughput_one_sa_imix``, 6.05 on 3.90, 4.84 on 3.71, "6, 6"
   ``top_throughput_one_sa_64_out``, 14.14 on 5.96, "no traffic", 6

Fairness tests
--------------

Each tenant keeps one frame size (1,518, 594, 594, 9,216, 1,518, 9,216, 594
and 1,518 bytes for tenants 1 to 8), so the scheduler has to count bytes, not
packets. A warm-up packet per SA caches every context. Once it has left, the
remaining frames are offered in the order that keeps each tenant's offered
bytes closest to its weighted part, and the first window opens 32,768 cycles
later, when the buffer has filled.

The offered load exceeds the shared buffer, so frames are dropped under
``BUF_FULL`` and the sequence numbers no longer match precomputed ciphertext.
The measured frames are therefore checked by SPI, length and gapless sequence
number instead of byte for byte. Every accepted frame must leave, and the
tenant counters must agree with what left.

The bytes of every egress beat are charged to the window of its cycle and to
the tenant in ``tuser``. The log prints, per window and tenant, the bytes, the
share, the deviation, the bound and the fewest frames inside the engine, which
shows whether the queue stayed backlogged. Note that the frame count includes
frames dropped under ``BUF_FULL``, so it can be high when drops occur.

Without egress backpressure the outbound direction alone runs faster than
150 Gb/s, so the queues never fill and the deviations reflect the offered mix
and the ESP overhead of each frame size. ``top_fairness_weights_paced`` drains
network egress at 100 Gb/s, with 24 bytes of wire overhead per frame, so all
eight queues are backlogged. It passes because DRR charges each outbound packet
the bytes that ESP adds (9.5 % on the 594-byte frames of tenant 7) and because
the in-flight limit of 32 KiB at reset keeps tenant 7 from holding its buffer
quota in packets that wait for egress, which had emptied its queue at 64 KiB.

``top_fairness_two_way`` loads both directions at once. Each tenant also has
an inbound AES-256-GCM tunnel SA, network ingress offers the peer's frames at
150 Gb/s in proportion to the weights, with the same frame size per tenant as
outbound (as ESP frames), and host egress is drained at 100 Gb/s. Each
direction is metered on its own egress port against its own total. Inbound
frames are checked on host egress by SA, tenant, status and length, and are
charged their ESP frame length. A two-way run simulates at about a third of
the speed of a one-way run, so the test measures one window, opened 16,384
cycles after the warm-up has left, and offers no frame after that window
closes. Commands run at a memory latency of 20 to 80 cycles while the SAs are
added and the counters read back.

With the default buffer minimum of 96 pages, a tenant of 9,216-byte frames can
hold only two frames for both directions once the shared pages are taken, so
its frames meet ``BUF_FULL`` and its queue runs dry. The specification promises
the bound only while a queue stays backlogged, so
``top_fairness_two_way_held`` sets the buffer minimums by frame size, which
lets more of their frames in, and checks DRR itself. It fails too: the
tenants of 9,216-byte frames, whose queues still empty at times, take far more
than their share, and the backlogged tenants of weight 8 far less.

``top_fairness_two_way_sized`` sets ``buf_min_split`` for its eight tenants
and each tenant's ``buf_min`` to twice the larger of its two directions' needs
under the sizing rule of the interface specification (section *Sizing buffer
minimums*), 996 pages with both reserves, so each half holds its own
direction's need. The generator computes the minimums from the rule and
stops if they do not fit the buffer. It offers frames for the lead and every
window measured, one window in ``make test`` and four consecutive windows in
``make fairness-long``, which runs ``top_fairness_two_way_sized_long`` from
``dv/top/long.list``.

In this test the testbench finds the fate of every frame at the egress ports.
Outbound, it decrypts bytes 48 to 63 of the ESP payload of each egress frame
with the keystream block of its SA and sequence number, which the generator
computes with the ``cryptography`` package. Inbound, it reads the same bytes
of the decrypted packet. The frame is matched to the next input frame of its SA
with those bytes, and the frames of the SA passed over were refused. The
refusals found must equal the direction's ``BUF_FULL`` counter, and each
tenant's frames taken less its refusals must equal its packets sent in
``STATS_READ``. The log then gives, per window and tenant, the frames refused
and the fewest frames admitted and not yet sent.

.. csv-table:: Measured fairness (seed 1, quantum 1,024 bytes)
   :header: Test, Egress (Gb/s), Window 0 largest (bytes), Window 1 largest (bytes), Bound for weight 8 (bytes)
   :widths: 28, 14, 20, 20, 18

   ``top_fairness_weights``, "153.97, 154.88", "20,243 (tenant 7)", "19,156 (tenant 7)", "17,408"
   ``top_fairness_weights_paced``, "97.96, 97.96", "5,426 (tenant 4)", "4,608 (tenant 5)", "17,408"
   ``top_fairness_two_way`` (outbound), 97.81, "63,784 (tenant 7)", not measured, "17,408"
   ``top_fairness_two_way`` (inbound), 103.00, "43,676 (tenant 6)", not measured, "17,408"
   ``top_fairness_two_way_held`` (outbound), 98.09, "125,841 (tenant 8)", not measured, "17,408"
   ``top_fairness_two_way_held`` (inbound), 102.71, "77,778 (tenant 7)", not measured, "17,408"
   ``top_fairness_two_way_sized`` (outbound), 97.97, "3,829 (tenant 4)", not measured, "17,408"
   ``top_fairness_two_way_sized`` (inbound), 102.87, "6,505 (tenant 6)", not measured, "17,408"

``make fairness-long`` measures four consecutive windows of
``top_fairness_two_way_sized``, with its tenants' minimums split between the
directions, at the minimums of the table of the interface specification. On
the RTL of commit ``a1c743f``, which differs from the release only in the key
schedule and the drop summaries, it passed in 799 s of wall time (670 s of
CPU time) in the simulator, with every core busy with other simulations.

.. csv-table:: Four windows of ``top_fairness_two_way_sized_long`` (seed 1, quantum 1,024 bytes)
   :header: Direction, Egress in each window (Gb/s), Largest deviation over the four windows (bytes), Bound (bytes)
   :widths: 16, 34, 30, 20

   Outbound, "97.98, 97.96, 97.97, 97.98", "11,980 (tenant 7)", "17,408"
   Inbound, "102.87, 102.87, 102.88, 102.86", "6,530 (tenant 6)", "13,312"

The top-level testbench also builds in Verilator, which ``make coverage`` uses
at ``-O0``. A build for speed at ``-O1`` compiled 9 of its 249 files in 18
minutes on the loaded machine and was stopped, so the speed of Verilator on
this testbench was not measured and the long run uses the simulator.
