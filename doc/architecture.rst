Architecture
============

Maceio-IPsec is a full-duplex inline ESP engine that is placed between a
100GbE MAC client and the host packet DMA of a DPU. Outbound frames come from
the host, are encrypted and leave on the network side. Inbound frames come from
the wire, are checked and decrypted, and are delivered to the host. The whole
engine runs on one clock (``clk``, 425 MHz) with one synchronous active-low
reset (``rst_n``). The MAC and DMA clock crossings lie outside the block.

The reset reaches the engine in two stages. Each lane takes ``rst_n`` through
a register at its border, and the context cache takes it from a register in
the top, so the reset trees of these kept modules start at a flop and not at
the port. The other units enter reset with the port and are released one cycle
after it, on the same edge as the lanes and the cache. The lanes and the cache
enter reset one cycle after the port, while the rest of the engine is already
held. The register port stays on the port reset, so it accepts an access in
the first cycle after reset. Every valid and ready output is masked by the
port reset at once.

A beat is 64 bytes, so one stream carries 217.6 Gb/s at one beat per cycle.
What is seen at the ports and registers is specified in the interface specification (``doc/interface.rst``). This
document describes how the engine is built and why.

Block diagram
-------------

.. code-block:: text

   host ingress    --> [parser] --+                          +--> [egress] --> network egress
                                  |                          |
   network ingress --> [parser] --+--> [ingress writer] ==> packet buffer ==> [egress] --> host egress
                                  |     and admission    4 banks x 64 KiB
                                  v                          ||  ^
                            [classifier]                     ||  | lane write-back
                                  |                  read    ||  |
                                  v               crossbar   vv  |
                            [SPI lookup]         (iSLIP)  [six AES-GCM lanes]
                                  |                       [with ESP framers ]
                                  v                              |
                          [context cache] --> [scheduler] --> dispatch --> lanes
                          [ 32 MSHRs    ]     DRR, token     sequence,       |
                                  ^           buckets        replay          v
                                  |                          pre-check    [commit and]
                          [command manager]                               [ reorder  ] --> egress
                                  |                                              |
                          [AXI4 master] <---- [statistics, lifetimes, events] <--+
                                  ^
   AXI4 master port <-------------+           [registers] <-- AXI4-Lite port

Every packet is stored once in the shared packet buffer. Control state
(descriptors, commit tags, queue links) moves through the pipeline, while the
bytes stay in their buffer pages until the egress port has read them. The lanes
read their input through the crossbar and write their output back into the
packet's own pages.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 4 22 26 48

   * - #
     - Unit
     - Top modules
     - Contents
   * - 1
     - Parser and classifier
     - ``mcx_parser`` (one per ingress stream), ``mcx_classify``
     - Ethernet with two VLAN tags, IPv4 with options and header checksum,
       IPv6 extension-header chain, UDP 4500 with the non-ESP marker, ESP.
       Offsets, SPI, sequence number, IV and selectors in one pass. Action
       per packet.
   * - 2
     - SPI lookup
     - ``mcx_spi_lookup``, ``mcx_spi_insert``
     - Two tables of 2,048 buckets by 4 ways, indexed by CRC-32 and CRC-32C of
       tenant and SPI. Cuckoo insert and delete engine with a breadth-first
       path search, versioned swap.
   * - 3
     - SA context cache
     - ``mcx_sa_cache``, ``mcx_mshr``
     - Tags for 128 sets by 8 ways, pin counts, crypto-context array, 32 MSHRs
       with one overflow line each, fill buffer and write-back, victim choice,
       per-tenant caps.
   * - 4
     - Command and key manager
     - ``mcx_cmd_mgr``, ``mcx_key_expand``, ``mcx_hpow``
     - Command ring fetch, ownership check, AES key expansion, H and its
       powers, ChaCha20 key install, drain tracking, completions.
   * - 5
     - Packet buffer and admission
     - ``mcx_pkt_buf``, ``mcx_admission``, ``mcx_ingress_wr``
     - Four 64 KiB banks, page allocator and link RAM, per-tenant and
       per-direction page accounting, bank write arbitration.
   * - 6
     - Fair scheduler and crossbar
     - ``mcx_sched``, ``mcx_drr``, ``mcx_xbar``
     - Descriptor RAM and queue links, 128 queues plus 32 MSHR lists and 64
       pending lists, DRR per direction, token buckets, dispatch, iSLIP read
       crossbar.
   * - 7
     - AES-GCM lanes (six)
     - ``mcx_gcm_lane``, ``mcx_aes_pipe``, ``mcx_ghash``
     - AES-128/256 counter pipeline with four key slots, GHASH with four
       accumulators over H^4 and a tail fold, GMAC.
   * - 8
     - ESP encapsulation and decapsulation
     - ``mcx_esp_hdr`` (at dispatch), ``mcx_esp_frame`` (in each lane)
     - Outer IPv4, IPv6 and UDP headers, ESP header, IV, padding, trailer,
       ICV insert and compare, pad check, transport header fix-up.
   * - 9
     - Sequencing and anti-replay
     - ``mcx_seq_replay``
     - Outbound sequence numbers and lease ends, inbound windows, ESN
       inference, dispatch pre-check, commit-time check and update, lease
       writes.
   * - 10
     - Commit and reorder
     - ``mcx_commit``, ``mcx_egress`` (two)
     - Commit tags, per-SA order chains, drop accounting, egress streams,
       page release.
   * - 11
     - Lifetimes, statistics and events
     - ``mcx_stats``, ``mcx_event_wr``
     - Lifetime counters and limits, per-SA and per-tenant counters, event
       coalescing, event ring and MSI.

The shared pieces are ``mcx_pkg`` (widths, fields and codes),
the interfaces with modports between units, ``mcx_axi_master`` (arbitration of
the AXI4 master), ``mcx_regs`` (the register file), the RAM, FIFO and arbiter
primitives, and ``mcx_top`` with flat ports.

The design starts from the architecture of *A 10 Gbps in-line network security
processor based on configurable hetero-multi-cores* (Section 3 for the iSLIP
crossbar between packet and crypto units, Section 4 for CRC hashing of the
selector into on-chip tables). Its boot-time tables, AH and HMAC-SHA-1 are not
carried over. The outbound and inbound flows (apply, bypass or drop by policy,
an event for a null outbound SA and a silent inbound drop) follow *IPSec
Implementation on Xilinx Virtex-II Pro FPGA and Its Application*, Sections 2.1
and 2.2. The comparison of scratchpad, hardware and software caches in
*Hardware and Software Co-design of IPsec Database Query* supports caching SA
contexts on chip with the full table in host memory.

Packet flow
-----------

Outbound, the host ingress parser checks the frame and finds the offsets. The
ingress writer stores the frame in buffer pages as it arrives, and admission
charges every page to the tenant. At ``tlast`` the descriptor goes to the
classifier, which resolves the action from ``tuser`` and the tenant's default.
An apply packet looks up its SA index in the context cache. A hit pins the line
and queues the packet on its tenant's outbound queue. A miss parks it on an
MSHR list. The scheduler picks a queue and dispatches its head packet. Dispatch
reads the crypto context, runs the drop checks, assigns the sequence number,
builds the outer headers and hands the packet to a lane. The lane reads the
packet through the crossbar, encrypts it and writes the ESP frame back into the
same pages. Commit releases it to network egress in per-SA order.

Inbound, the network ingress parser finds the SPI, the sequence number, the IV
and the offsets. The SPI lookup maps tenant and SPI to an SA index, and the
flow continues as outbound. Dispatch compares the destination address with the
context and runs the replay pre-check. The lane decrypts, compares the ICV,
checks the padding and writes the inner packet back in place. Commit re-checks
the replay window, updates it and releases the packet to host egress. An
unknown SPI is dropped and counted, with no event. A frame that is not ESP takes
the tenant's default action.

Bypass and exception packets skip the cache and the lanes. They still pass
through the queues, DRR and commit, so their bytes count toward fairness and
every packet is accounted for in one place.

Packet buffer
-------------

The buffer holds 256 KiB in four single-port banks of 512 words by 1,024 bits.
A cell is one 128-byte bank word, and a page is two cells in a bank pair. Page
``p`` uses word ``p/2`` of banks 0 and 1 when ``p`` is even, and of banks 2 and
3 when ``p`` is odd. Bit 1 of the page number selects which bank of the pair
holds the first cell, so the first cells of short packets spread over all four
banks. There are 1,024 pages of 256 bytes, and a packet is a chain of pages
named by its head page.

Each bank alternates phases. Banks 0 and 2 read on even cycles and write on odd
cycles, banks 1 and 3 the reverse. Every bank therefore gives one read and one
write every two cycles, and a stream can read or write the two cells of a page
on consecutive cycles. Single-port macros are used because the PDK offers no
dual-port RAM of this size.

The free list and the packet chains share one next-page link RAM, kept in two
copies that are written together. One read port serves the allocator through a
small prefetch FIFO, the other serves the chain walkers of the lanes and egress
ports. Release splices a whole chain onto the free list in one write.

An outbound apply packet gets one extra page at ``tlast`` when its ESP output
would not fit in its input pages. The lane writes its output into the packet's
own pages. This is safe because output cell *k* is completed only after input
cell *k* has been read. Outbound output trails input by the header growth, and
inbound output is taken from later input.

Admission charges pages to a tenant and direction. Each tenant has a
guaranteed minimum and a quota, and each direction has a reserve. A page is
granted when the tenant stays within its quota and either stays within its
minimum, finds room in the shared pool, or finds room in the direction's
reserve. The shared pool is the buffer less all minimums, both reserves and the
pages in use above minimums. A packet that cannot get a page is dropped at
``tlast`` and its pages are released. A packet waiting on a cache miss holds
only pages charged to its own tenant.

The minimum is kept by one of two rules, chosen per tenant by the
``buf_min_split`` bit of TENANT_SET. A shared minimum covers both directions
together, so a backlog in one direction can hold all of it. A split minimum
keeps half for each direction, and a direction above its half is also bounded
by the quota less the other direction's unused half. ``mcx_admission`` holds
the minimum, its two halves and the bit in flops beside each tenant's counters,
so the grant decision reads one tenant's entry through a multiplexer and
compares it in the same cycle. The running count of pages above the minimums
(``above_min``) is updated from the grant tenant, the release tenant and the
configured tenant of that cycle. Each term compares the tenant's count under
its rule before the cycle with its count under the rule after it, so a
TENANT_SET that changes the bit while the tenant holds pages keeps the count
exact.

Crossbar
--------

The read crossbar connects the four bank read ports to eight outputs (six
lanes and two egress ports). An output requests every bank that holds one of
its next cells within its prefetch window of two pages for a lane and four for
an egress port. iSLIP runs every cycle over the two banks in read phase. Each
bank grants the requesting output next from its grant pointer, each output
accepts one grant from its accept pointer, and the pointers advance only on a
grant accepted in the first iteration. An egress port requests only cells that
are fully written. The write side is a plain arbiter per bank over the two
ingress writers, which take priority because the MAC cannot be held for long,
and the six lane write-back ports.

Each reader sets a one-hot bank register for a slot when it issues the cell and
clears it on the ack, and it gives the oldest slot it may still consume as the
head. The crossbar matches on these registered bank bits and takes the page
only for the bank address, so the match at the lane border starts at
registers. If you add a reader, it must keep the bank bits equal to the bank of
the requested page and cell (the crossbar checker asserts this).

SA contexts and coherence
-------------------------

SA contexts live in host memory as one 1 KiB record per SA index, written and
read only by the engine. The context cache is the single point of coherence,
so commands reach a context only through it. It has 1,024 lines in 128 sets of
8 ways, write-back, plus 32 overflow lines, one beside each MSHR. A slot number
covers both (1,056 slots).

The fields of a line are split by who accesses them, to keep every array within
one access per port per cycle:

* The cache holds the tags and the crypto array (round keys, H powers, salt,
  configuration, tunnel template, lifetime limits), read once per dispatch.
* The sequencing unit holds a 1R1W array of outbound sequence numbers, a
  1R1W lease-end array beside it (SA index, current and next lease end, where
  the current end applies while a renewal is in flight) and a single-port
  array of inbound windows (top and bitmap in one word).
* The statistics unit holds a 1R1W array of lifetime counters and a 1R1W array
  of per-SA statistics.

A fill writes all of them, except that the sequencing arrays are left alone
when the record is unusable (invalid, of another epoch or deleted). The
sequencing unit takes the record's own direction, so only a usable outbound
record gets a lease write, and that fill leaves its line dirty so that the
eviction writes the next sequence number back. A write-back reads the dirty
ones. Read beats
of different IDs may interleave, so every beat lands at once in a fill buffer
RAM that holds one 16-beat record per MSHR, and records leave it in the order
of their last beats. A miss allocates an MSHR and later packets of the same SA
join that MSHR's list, stamped with its slot and version. When the fill
completes the list is spliced into the tenant queue in one step and its
packets are pinned, so per-SA order holds. A lookup also compares the tags of
the overflow lines, so one SA never has two lines. A miss on an SA whose
write-back is in flight issues its read only after the write response. A line
is pinned from lookup until its packet commits, and only unpinned, unlocked
lines are replaced.

A line belongs to the tenant that its record names, whichever tenant's packet
or command filled it, and its occupancy is charged to that tenant. Tenant
ranges may overlap, so packets of several tenants and both directions can meet
one SA. An MSHR list holds the packets of one tenant and one direction. The
first MSHR of an SA is its leader, which reads the record. A packet that meets
the leader joins the MSHR of its own tenant and direction, the leader or a
follower, and allocates a follower under its MSHR cap when there is none. A
follower reads nothing and claims no line. When a leader with followers ends,
at its fill or at a command's unlock, it splices its own list, keeps the line
locked and lets the read stage splice each follower's list into that
follower's own queue, one item each, before the lock is released. Every
spliced list is judged against the line, so the lists of other tenants are
dropped under ``OWNERSHIP`` and pin nothing. No follower is allocated beside an
ending leader, and a command lock waits until the leader has ended, so the end
takes a bounded number of items.

Each tenant has an MSHR cap and an occupancy cap. The occupancy cap applies to
invalid ways too, and a tenant holds at most ``SET_WAY_LIMIT`` ways of one set.
A miss takes the first of these that exists:

#. an invalid way, while the tenant is below its occupancy cap and its set
   limit,
#. the tenant's own least recently used unpinned way in the set,
#. another tenant's least recently used unpinned way that has been idle for
   the cold time, under the same two limits,
#. the MSHR's overflow line.

A miss never waits for a way, a tenant never displaces another tenant's
recently used line, and a set whose ways stay pinned starves nobody. A tenant
at its MSHR cap parks new packets on its own pending list, and while that list
is not empty all of its new packets join it. There is one pending list per
tenant, shared by both directions. Other tenants are not held.

The MSHR cap also bounds a tenant's overflow lines. An overflow line claimed
by a lookup is charged to its tenant until the line is freed, which happens
once the last packet pinning it has committed. A new miss into an overflow
line parks, as at the MSHR cap, while its tenant holds as many overflow lines
as its MSHR cap, and the tenant's pending list is retried only below that
count. A tenant at its occupancy cap with an MSHR cap of c therefore keeps at
most 2c of the 32 MSHRs from having a free overflow line (c MSHRs in use and c
lines held beside other MSHRs), and the other tenants' misses into overflow
lines go on. A retry is not tested again at its decision, because its tenant
was picked below the count and cannot claim another line before it. Lines
claimed by a command's lock are not charged, because commands never park.

A miss never holds up the lookups behind it. Dirty victims are written back
through 64 write-back entries, and an entry is held from the decision that
evicts the line until the write response. A new miss parks its packet on the
pending list, as at the MSHR cap, when its victim is dirty and fewer than five
entries are free, or when it would leave fewer than three MSHRs free (three
MSHRs with free overflow lines, for a miss into an overflow line). The entries
and MSHRs kept back serve retries of pending lists, commands and overflow-line
releases. These enter the tag read stage only when an entry and an MSHR are
sure to be free at their decision, so the read stage never stops for them and
a retried packet never parks again for want of them, which would put it behind
later packets of its SA. Retries are picked round robin over the tenants that
have parked packets and room under their MSHR cap, so such a tenant waits for
at most one pick of every other tenant, and new misses of other tenants can
never take the last entries from it. An overflow-line release needs only a
write-back entry and enters ahead of retries and lookups, so overflow lines
held by unpinned dirty SAs always drain. A flush or a delete drain takes entries
only as a new miss may, and holds at most eight at a time, so writing a whole
tenant back does not park other tenants' dirty misses.

The number of entries follows from the miss rate. With 32 MSHRs and a read
latency of 2,000 cycles, misses complete at most once every 62.5 cycles. A
dirty victim holds its entry for the 2,000-cycle write latency plus its capture
and 16-beat burst, about 2,030 cycles, so 2,030 / 62.5 = 33 entries keep up
with the MSHRs. The queue holds 64, of which new misses may use 60, so misses
run at the full MSHR rate for write latencies up to about 3,700 cycles
(60 x 62.5 cycles, less the capture). The write-back outstanding limit is the
number of entries, because the AXI master issues every write it is given.

Complete records leave the fill buffer one at a time, in the order of their
last beats, and each holds the record path (victim check, crypto array write,
sequencing and statistics fields, decision) for about 25 cycles. An MSHR has at
most one record in the buffer, so a fill waits for at most the 31 records of
other MSHRs that completed before it (about 775 cycles), and for at most c
records of a tenant whose MSHR cap is c (25c cycles, 200 cycles at a cap of
8). A command's lock adds at most one more record, because commands run one at
a time. The isolation limits are measured for tenants whose SAs stay cached,
and their packets never use the record path. A tenant that misses as well
sees each fill delayed by a thrasher by at most 25c cycles, which is within
the 256-cycle latency limit for MSHR caps up to 10, so the path is first in,
first out with no per-tenant arbiter. A record whose dirty victim has not yet
been read by its write-back holds the path until it has.

A fill read with an error response installs nothing. The line claimed for the
miss is freed, the packets parked on the MSHR are moved as drops under
``SA_INVALID``, and neither the crypto array nor the sequencing and statistics
units are written, so no lease write follows. A command waiting on the fill
keeps the line locked, with no usable record, until its unlock. An unlock
always frees a line that holds no usable record, so the next packet of the SA
reads the record afresh. A write-back with an error response frees its entry
once its event has been taken. The cache raises ``MEM_ERROR`` events on its
own event port, which is merged with the classifier events.

A failed write-back leaves a record in host memory that must not be read
again, so it also sets the SA's bit in the blocked store. The store is a
256 x 64 two-port RAM with one bit per SA index. It is read beside the tag
RAM, with the address of the item about to enter the tag read stage, and the
bit is registered into the decision snapshot with the tags. A lookup that
misses on a blocked SA is dropped under ``SA_INVALID`` and allocates no MSHR.
The locks of SA_UPDATE and STATS_READ by SA ask to be refused on a blocked SA.
Such a lock takes no MSHR and reads no record, its unlock is answered at once,
and the command completes with ``MEM_ERROR``. Other locks read the record as
usual and return the bit with their grant, and packets that joined such a fill
are moved as drops. The unlock frees the line of a blocked SA that was not
deleted, so a lock cannot leave the old record cached. An install clears the
bit, and so does the write-back of a deleted record with an OKAY response.

Updates are read-modify-write and take the read port for one cycle, in which
the tag read stage takes no item. They wait in a four-entry queue, of which
write-backs may fill three, so the entry an install needs is always free. An
item whose SA has an update queued or arriving sees the update's value in
place of the RAM bit until it leaves the read stage. A miss whose fill waits
for a write-back of its SA, or is allocated in the cycle that write-back is
freed, is marked stale when the write-back fails. Its record is then treated
as unusable and its line is freed, unless a command has joined the fill.
After reset the store is swept to zero in 256 cycles, during which the tag read
stage takes nothing, so lookups and commands wait at the cache inputs.

Outbound sequence numbers are leased. A fill advances the sequence number in
host memory by the lease and no number is issued from the line until that write
has its response. The fill still completes at once, and its packets wait in the
scheduler (see `Scheduling and dispatch`_). The line writes back a new lease before the old one runs out,
so a reset never reissues a number under the same key. Every record carries the
context epoch under which it was written, and a fill that finds another epoch
treats the record as invalid, so a window that lived only in the cache is never
revived after a reset.

A lease write with an error response expires the SA hard. The sequencing unit
keeps that expiry per slot and answers it beside the sequence number at
write-back, and the record carries it in flags bit 6. A fill of such a record
restores the expiry, writes no lease and raises the expiry again toward the
statistics unit. The fill clears the statistics unit's own expiry flag, so the
cache hands such a record to the sequencing unit only after the statistics
unit has taken its fields. SA_UPDATE does not touch the sequencing unit and
keeps the expiry. A write-back asks for the statistics only after the
sequencing answer, which waits for a renewal in flight, so the hard-expired
bit of a renewal that fails reaches the record.

Commands
--------

The command manager reads 128-byte commands from the command ring and executes
them in ring order, one completion each. Ownership is checked first. SA_ADD
locks a line, expands the key, computes H = E_K(0) with an iterative AES and
H^2 to H^4 with a GF(2^128) multiplier, inserts the SPI for an inbound SA and
installs the context. The SPI insert engine shares the table ports with
lookups and is granted at least one cycle in four. It searches breadth-first
over at most 64 buckets in 16 groups of four, which reaches every path of two
moves and some of three, well inside the specification's limit of 8 moves.

A ChaCha20-Poly1305 SA runs neither the key schedule nor the hash. Its 256-bit
key is written as it is into round keys 0 and 1, where an AES-256 key sits, and
every other round key and H power is zero. The crypto array and the old-context
table therefore keep their width, and the lane reads the key from the same
place for every suite. The key expander restarts on every start and can
outlive an AES command that fails at its lock. A ChaCha20 command never starts
it and never takes its output, so a schedule left running cannot reach a
ChaCha20 context. SA_UPDATE reads the suite from the locked context, never from
the command.

SA_UPDATE and SA_DELETE are hitless. Per tenant and direction the engine
counts packets admitted and packets that have passed lookup. The command takes
a snapshot of the admitted count and waits until the looked-up count reaches
it. Only then does SA_UPDATE copy the old crypto fields into a four-entry
old-context table, write the new fields between two lookups and flip the
version bit, taking the pin count as the old version's count. Packets stamped
with the old version read the old-context table at dispatch and finish with the
old keys. SA_DELETE likewise removes the SPI and marks the line deleted after
the snapshot is reached. Both complete when the old count (the pin count, for
delete) reaches zero.

Event ring
----------

The event writer takes one event a cycle from the classifier, the statistics
unit and the sequencing unit in turn, and writes each as one 64-byte record in
ring order. Up to eight writes are in flight, and their answers return in
order. Ring room counts every record issued since ``EVT_CONS``, answered or
not.

A slot whose record write has an error response enters a table of 16 failed
slots, together with the loss it owes (one for an event, the count for an
``EVENTS_LOST`` record). The slot is written again at once with an
``EVENTS_LOST`` record of that count. If that write also fails, the slot waits
for the next event taken or dropped, so an event that arrives while a rewrite is
in flight does not add a write. Records behind a failed slot are written and
answered as usual. ``EVT_PROD`` stops at a slot in the table. Once that slot
is answered OKAY, ``EVT_PROD`` moves in one step to the next failed slot or the
first record not yet answered, so the records it passes are signalled by one
MSI when they reach ``EVT_COAL_COUNT``.

A new record is issued only while the table could take every new record in
flight if each of them failed. With eight records in flight at most, this
limit binds only once nine or more failed slots are waiting. You will see it
when memory refuses every event write for a while. Events that arrive while it
binds are dropped and counted in ``EVENTS_LOST``, as on a full ring.

Scheduling and dispatch
-----------------------

There are 128 queues, tenant by direction, kept as linked lists in a queue link
RAM beside the descriptor RAM, together with the 32 MSHR lists, the 64
per-tenant pending lists, 16 fill hold lists and the two lists of each of the
32 lease-end holds, so a list moves between them in one step. A link
word holds the next packet's head page and its length, so DRR knows the length
of a new head packet without reading the descriptor RAM. Each direction has
its own DRR pointer and current-queue state, frozen while the direction is
closed by its in-flight limit or has no eligible queue. A two-way round robin
between the directions takes the single dispatch slot per cycle. DRR picks among eligible queues with a
128-bit find-first-set from the pointer, keeps a byte deficit per queue, and
gives a queue a quantum of its weight times the base quantum. A queue whose
token bucket is empty is not eligible.

No packet waits in the decision stage for host memory. The sequencing unit
tells the scheduler when it queues the lease write of an outbound fill or
SA_ADD, and when any lease write of a slot is answered. ``mcx_sched_hold``
keeps one hold per open fill lease, 16 in all, which is one per lease write
the sequencing unit keeps in flight. An MSHR list spliced for that slot goes
onto the hold's list instead of the tenant queue, and so does every later hit
on the slot, which the scheduler finds by comparing the slot of each appended
outbound packet with the open holds. When the lease is answered, the hold list
is spliced onto the tail of the tenant's outbound queue ahead of any enqueue in
that cycle, so the SA keeps its order and the rest of the tenant never waits
for the fill. The MSHR itself is freed at the fill as before, so held packets
count against no MSHR cap.

A renewal is written at half the lease, so it is normally answered long before
the lease runs out. When it is not, ``mcx_sched_park`` keeps the SA's packets
beside the queue in one of 32 lease-end holds, one for every renewal the
sequencing unit can keep in flight or waiting. Each hold has two lists: a
parked list, which takes the SA's packets that reach the decision stage, and an
arrival list, which takes the SA's later packets from the cache as the fill
holds do. A hold opens when a packet meets the lease end, or earlier, when the
decision stage numbers a packet that leaves 10 or fewer numbers while the
renewal is open. From the first parked packet on, every packet of the SA that
reaches the decision stage is parked as well.

Packets of the SA that were queued before the hold opened are still in the
tenant's queue or between the pick and the decision stage, and they must pass
the decision stage before the hold can give anything back. So the hold records
a mark as it opens: the packet appended to the tenant's outbound queue in that
cycle, else the queue's tail, else the last packet picked while any packet is
still before the decision stage. The hold is sealed when the mark leaves the
decision stage. Once it is answered and sealed, the arrival list is spliced
behind the parked list and the whole list onto the tail of the tenant's
outbound queue, and the hold closes. A hold that holds nothing closes as soon
as it is answered.

A parked packet goes back onto its list through the append port in the cycle
after its decision, ahead of enqueues and list moves, with the descriptor it
already has in the descriptor RAM. It passes the tag stage to free its keys in
order, takes no tag, and is returned to the in-flight count and to the flush's
count of dispatched packets. The decision stage waits at the lease end only
when all 32 holds are taken.

The sequencing unit decides a renewal only in the cycle of a read of the slot,
and a fill that waits for room takes a freed place in the next cycle. So a fill
lease takes a place only while seven more are free for renewals, and renewals
that still find no room wait in a list of 16 in front of the lease write
queue, each with its lease word already written, and take every freed place
before any fill. A slot with a waiting renewal counts as pending for dispatch
and for write-back.

A retry of a pending list sends only the packet at its head back to the cache.
The cache asks for a retry only while the tenant has room under its MSHR cap,
so that packet never parks again, and it asks for the next one once the
decision on this one leaves room. A longer replay could park a packet a second
time at the tail, behind later packets of its SA that joined the list
meanwhile.

The classifier checks an outbound sideband SA index against the tenant's range
before lookup, so a packet never pins another tenant's line. Dispatch reads the
crypto context (or the old-context entry) and runs every drop check before it
changes any state. Only a packet that passes them all is given its outbound
sequence number and charged to the outbound lifetime. The hard-lifetime test
compares the count with the limit minus the packet length formed one stage
earlier, so the back-to-back loop on one SA is one add and a select. A lane
takes a new packet only while its queued work is under about 64 blocks, so
packets wait in the scheduler queues where DRR orders them.

An outbound fragment under a transport SA passes the ownership check and then
takes its tenant default, which classification copied into the descriptor with
the frame length before the cut to the IP length. It keeps its place in the
SA's commit order and releases its keys and pin like a packet dropped at
dispatch, but takes no sequence number and charges no lifetime.

A lifetime word written from outside dispatch (the counts that a fill loads,
or the clear of SA_UPDATE) is held in the statistics unit until dispatch has
written that slot in neither the current nor the previous cycle. Dispatch
writes back a count read two cycles earlier and forwards its own last two
writes, so a word written into the array at any other time could be
overwritten by a count from before it. From the cycle the word takes effect,
reads of the slot see it. The inbound charge pipeline at commit forwards a
load into the charge in flight in the same way.

Each packet goes to the lane with the least queued work. A job counts as
queued on its lane from the lane choice until the lane counts it itself, which
happens when the lane's input register passes the job on. Two packets chosen a
few cycles apart therefore never both find the same lane empty, and the
packets of one SA spread over the lanes while commit restores their order.

Dispatch is built from blocks that can each be laid out on their own. The context
stage (``mcx_dispatch_ctx``) reads the crypto context and runs the checks that
need only the context. The check, key and template queues are RAM FIFOs
(``mcx_fifo_ram``), the decision stage is ``mcx_dispatch_decide`` and the tag
and lane stage is ``mcx_dispatch_handoff``. The list state of ``mcx_sched_lists``
grows with the number of tenants, which its ``TENANT_COUNT`` parameter sets, so
the block can be laid out at a reduced size with the same structure.

Lanes
-----

Each lane accepts one 16-byte block per cycle. The AES pipeline does one round
per stage with round keys from one of four key slots, selected by a tag that
travels with each block. Keystream generation starts at dispatch, before the
data arrives, because both IVs are known then (outbound from the sequence
number, inbound from the parser). GHASH aggregates four blocks over H^4 with
four interleaved accumulators and a two-stage multiplier. A tail then folds in
the job's last block *E* and the length block *L* as (*Q* xor *E*) x H^2 xor
*L* x H, where *Q* is the sum of the four accumulators, so no extra pass is
needed. E_K(J0) runs on a second way of the AES pipeline that shares the
round-key select with the keystream way, and enters in the same cycle as the
job's first counter block, so jobs of any length follow each other with no idle
cycle. Each lane registers its job input, so the key-slot check starts from a
lane flop.

A lane holds two suite cores side by side in ``mcx_lane_core``: the AES-GCM
core above and the ChaCha20-Poly1305 core (``mcx_chacha_core``). The framer
hands every job to ``mcx_lane_core`` with the ``chacha`` bit of its lane job,
and the lane core sends it to the core of its suite. Jobs of both suites can
follow each other in any order. Each core keeps its own jobs in order, so the
lane core only has to remember the suite of every job at four points: the job,
the text in, the text out and the tag. It keeps three FIFOs of one bit a job,
32 deep, filled when a job is taken. The tag FIFO holds every job, and the two
text FIFOs hold only the jobs that have text (ceil(*T*/16) blocks for *T* text
bytes). Text in goes to the core of the oldest job still taking text, and text
out and tags are taken only from the core of the oldest job still owing them.
A core whose output belongs to a later job waits, while the core of the earlier
job goes on, so neither core can hold up the other.

The lane core takes a job only when both cores and all three FIFOs have room,
so its ready follows lane state and never the suite of the job offered. The AES
path passes the lane core through multiplexers only, with no register, so AES
jobs keep the cycles of the AES-GCM lane alone.

An AES job loads its key slot and waits for a slot still in use as before. A
ChaCha20 job never loads or waits for an AES slot. Its 256-bit key comes from
round keys 0 and 1 of the job's key material (key byte 0 in bit 127 of round
key 0), and the ChaCha20 core keeps it in key slots of its own. ESP framing is
the same for both suites: an 8-byte IV, a 16-byte ICV, padding to 4 bytes and
the same AAD, so the framer only passes the suite bit on.

The framer works as a splice: the input prefix with byte patches, the header
template from dispatch, the transformed payload, then the trailer and ICV. For
IPv6 with UDP encapsulation it sums the UDP payload as it passes, holds the
first output page and patches the checksum into it last. Inbound transport
fields that are known only after the trailer are patched the same way.

The framer reports to dispatch, as the lane's queued work, the 16-byte blocks
of its jobs that the reader has not yet handed on. A packet stops counting
once it has been read, so the lane takes its next job while the text and tag
of the last one are still in the core. This keeps the deeper ChaCha20-Poly1305
core, which holds a job 40 to 60 cycles longer than the AES-GCM core, from
delaying the packets behind it.

Poly1305 takes each job's AAD block, its ciphertext and its lengths block at
one block per cycle and gives the tag 10 cycles after the last text block
enters the core, against 9 for AES-GCM. The framer's writer finishes one packet
while it fills the next, and a late tag holds the lane on short packets. The
final reduction therefore adds each limb for every carry it can receive and
passes the carries through all five limbs in one stage of selects.

Ordering and commit
-------------------

Every dispatched packet owns one of 256 commit tags until it commits. Order
chains are linked forward. Each slot (and, for bypass, each tenant and
direction) keeps its last dispatched tag with a generation number. At dispatch
the new tag is written into the successor field of that tag if it is still
live with the same generation, otherwise the new tag starts with its
predecessor done. A commit in the same cycle as the link is bypassed. No tag
state is ever judged by a recycled tag number.

A tag keeps two sticky bits, predecessor done and predecessor committed. A
tag commits when its lane is done and its predecessor has committed, and an
outbound network tag must also have been released. Only then is an inbound
replay window checked again and updated. Outbound, a tag is released to egress
once its predecessor is done and its first output cell is written. An outbound
tag counts as done for its successor once its release is staged with its output
fully written, once its egress has started sending it, or at its commit. Every
other tag is done at its commit. Fully written packets are sent in release
order. This keeps a later packet of the same SA from overtaking an earlier one
that is still waiting for cut-through.

The release and commit picks each choose a ready tag in one cycle and hold it
in a stage register while they read the tag's record, then hand it on. Tags
leave a stage in the order they entered it, so a fully written tag is done for
its successor as soon as its release is staged, and every tag counts as
committed for its successor as soon as its commit is staged. The successor is
then picked two cycles after its predecessor. One SA can release and commit a
packet every two cycles in each direction, where the 64-byte line rate needs
one every 2.9 cycles.

A new tag links behind the chain's tail while that tag is live, has the same
generation and chain, and still owes its successor either event. An event of
the tail in the cycle of the link is taken over by the new tag at once. The
generation number alone is not enough, because it wraps while an SA is idle.

Budgets
-------

Figures are computed from the clock, the line rate and the sizes above. None of
them is measured yet. A frame of *L* bytes is taken to occupy *L* + 20 byte
times on the wire (preamble and inter-frame gap), and it is stored as *L* bytes
in the buffer, which slightly overstates the buffer and lane load. At 425 MHz
100 Gb/s is 29.4 bytes per cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Resource
     - Need and what it assumes
     - Capacity
   * - Lanes at IMIX, both directions
     - 4.2 lanes. IMIX of 64, 594 and 1,518 bytes in 7:4:1 is 0.077 packets
       per cycle per direction, and a packet costs its 16-byte blocks plus 4
       cycles (AAD, length block and two gap cycles).
     - 6 lanes of 16 B per cycle (326 Gb/s)
   * - Lanes at 128 B, both directions
     - 4.8 lanes. 0.199 packets per cycle per direction at 12 cycles each.
     - 6 lanes
   * - Lanes at 64 B outbound at 90 %, 128 B inbound at line
     - 4.9 lanes. 0.315 outbound packets per cycle at 8 cycles and 0.199
       inbound at 12.
     - 6 lanes
   * - Lanes at 9,216 B, both directions
     - 3.7 lanes. 29.4 bytes per cycle per direction over 16 bytes per lane
       cycle. One packet occupies one lane for 580 cycles.
     - 6 lanes
   * - Lookup, dispatch and commit
     - 0.51 packets per cycle in the 64 B row, 0.40 in the 128 B row. Every
       packet, bypass included, takes one dispatch and one commit.
     - 1 per cycle each
   * - Bank reads and writes
     - About 1.03 cell reads and 1.03 cell writes per cycle in the 64 B row.
       Every cell is written at ingress, read and written by a lane and read
       by egress. A 64 B or 128 B packet fills one cell.
     - 2 reads and 2 writes per cycle, first cells spread over all 4 banks
   * - Inbound window array (1RW)
     - 0.60 accesses per cycle at 128 B inbound line rate (pre-check read,
       commit read and commit write). Inbound 64 B at line rate would need
       1.05 and is not a target.
     - 1 per cycle
   * - Outbound sequence array (1R1W)
     - 0.315 reads and 0.315 writes per cycle at the 64 B outbound target.
     - 1 read and 1 write per cycle
   * - Descriptor and queue link RAMs (1R1W each)
     - 0.51 per port in the 64 B row (descriptor write at ``tlast`` and read
       at dispatch, link write per enqueue and read per dequeue).
     - 1 read and 1 write per cycle each
   * - Lifetime and statistics arrays (1R1W each)
     - 0.51 read-modify-writes per cycle in the 64 B row (outbound lifetime
       at dispatch, inbound lifetime and every statistic at commit).
     - 1 read and 1 write per cycle each
   * - SPI tables (1RW each)
     - 0.2 lookups per cycle at 128 B inbound, one bucket read per table.
       A cuckoo insert adds at most 3 moves.
     - 1 per cycle each
   * - AXI4 read data for fills
     - 16 beats per 1 KiB record. The read channel bounds fills at one per 16
       cycles, below what 32 MSHRs could issue at 200 cycles of latency.
     - 1 beat per cycle

The latency budget is for a 1,500-byte outbound packet on an idle engine with a
cached SA and no UDP encapsulation over IPv6, from the first input beat to the
first output beat. Host ingress is driven at one beat per cycle and network
egress never deasserts ``tready``.

``make test TESTS=top_latency_1500`` sends 32 such packets, each once the one
before has left and ``STATUS.IDLE`` is set, two on each phase of the cycle
count modulo 16 and at distances of about 70 to 580 cycles from the last beat
of the packet before. The tenant has weight 1 at the reset ``DRR_QUANTUM``.
Over seeds 1 to 8 on commit ``43488eb`` the first output beat of an AES-256-GCM
packet left 86, 87, 90 or 91 cycles after the first input beat, so the worst
is 91 cycles against the target of 96.

The planned cycles of each step stand beside those of a packet that took the
worst figure (seed 1). The measured step ends at the first cycle of the event
named in the last column, counted from the first input beat as cycle 0.

.. list-table::
   :header-rows: 1
   :widths: 40 10 10 10 10 20

   * - Step
     - Planned
     - Planned total
     - Measured
     - Measured total
     - Measured step ends at
   * - 24 input beats, stored before classification
     - 24
     - 24
     - 23
     - 23
     - Last input beat accepted
   * - Last cell write, descriptor, classify, cache hit
     - 6
     - 30
     - 15
     - 38
     - Descriptor enqueued after the hit
   * - Enqueue and DRR pick
     - 4
     - 34
     - 9
     - 47
     - Context read request of dispatch
   * - Dispatch (context read, sequence number, header, lane choice)
     - 6
     - 40
     - 9
     - 56
     - Lane job accepted
   * - AES pipeline (keystream started at dispatch) and alignment
     - 18
     - 58
     - 20
     - 76
     - First block out of the core
   * - First output cell framed and written
     - 8
     - 66
     - 6
     - 82
     - First cell written by the lane
   * - Release, egress crossbar read, output register
     - 7
     - 73
     - 9
     - 91
     - First output beat

The testbench probe of ``top_latency_1500`` prints the first cycle of every
stage below for each packet (lines ``latency probe:`` of the simulator log).
The pass or fail check stays at the ports. The table gives the fastest and the
slowest packet of seed 1 for each suite, the ChaCha20-Poly1305 ones from
``make test TESTS=top_latency_1500_chacha``.

.. csv-table::
   :header: "AES-GCM, fastest", "AES-GCM, slowest", "ChaCha20-Poly1305, fastest", "ChaCha20-Poly1305, slowest", Stage
   :widths: 10, 10, 12, 12, 56

   0, 0, 0, 0, First input beat accepted
   23, 23, 23, 23, Last input beat accepted
   25, 25, 25, 25, Last beat leaves the parser
   27, 27, 27, 26, Last cell written by the ingress writer
   29, 29, 29, 29, Frame chained
   30, 30, 30, 30, Parse result ready
   31, 31, 31, 31, Stored descriptor accepted by the classifier
   33, 33, 33, 33, Classified descriptor accepted
   34, 34, 34, 34, Lookup descriptor accepted by the cache
   38, 38, 38, 38, Descriptor enqueued after the cache hit
   43, 47, 43, 47, Context read request of dispatch
   45, 49, 45, 49, Context read response
   52, 56, 52, 56, Lane job accepted
   53, 57, 53, 57, Job taken by the framer and by the core
   57, 61, 57, 61, First cell request of the lane
   59, 64, 60, 63, First cell request acknowledged by the crossbar
   61, 66, 62, 65, First cell response
   63, 68, 64, 67, First block from the reader
   65, 70, 66, 69, First block offered to the core
   71, 75, 98, 102, First block taken by the core
   72, 76, 99, 103, First block out of the core
   77, 82, 104, 109, First cell written by the lane
   80, 85, 107, 112, Network release accepted
   81, 86, 108, 113, First egress cell request
   85, 90, 112, 117, First egress cell response
   86, 91, 113, 118, First output beat

Two steps set the spread. In about every other packet the context read of
dispatch comes 9 cycles after the enqueue instead of 5, because the tenant's
queue is still paying the debt of the packet before and waits one more DRR turn
(see ``doc/known_issues.rst``). The lane writes its first cell 5 or 6 cycles
after the first block leaves the core. A bank is read and written in alternate
cycles, so an access that meets the other phase of its bank waits one cycle.
The first cell request is acknowledged 2 or 3 cycles after it is made for the
same reason, but the core takes its first block later than the reader offers
it, so that cycle does not reach the output.

Most of the cycles beyond the plan are spent in the parser, in dispatch and
in egress. The parser gives its result 7 cycles after the last beat, because
the frame tail passes the checksum tree and the length checks first. A frame
end that finds its queue empty meets its header result in the cycle it is
made. The release pick reads each lane's progress port directly, an idle
egress asks for a packet's first cell in the cycle it picks the packet, and
the egress read adapter passes a cell response to the output in the cycle it
arrives while it holds no cell. The crossbar registers every read request at
its border, and the lane registers every cell response and link response at
its own.

The ChaCha20-Poly1305 packet takes the AES-GCM cycles up to the core, which
takes its first block 45 cycles after the job, against 18 for AES-GCM. The
nonce exists only from dispatch, and the 80 add-xor-rotate steps of a block
take 40 cycles at two steps a stage, the most that meet the clock. Over the
same packets on seeds 1 to 8 the first output beat leaves 113 to 118 cycles
after the first input beat, so the worst is 118 cycles, 22 past the target of
96. Reaching the target would need the generator started ahead of dispatch,
which was not built.

At the slow corner an AES round, a 128-bit find-first-set and half a
GF(2^128) multiply each fit in one stage of 2,353 ps.

RAMs
----

All RAMs sit behind ``mcx_ram_*`` wrappers. Arrays over 4,096 bits map to the
PDK's macros, the single-port fakeram or, for narrow arrays that need a read
and a write in every cycle, the 1R1W fakeregfile.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Array
     - Unit
     - Words x bits
     - Ports
   * - Packet banks (4)
     - 5
     - 512 x 1,024
     - 1RW
   * - Page links (2 copies)
     - 5
     - 1,024 x 10
     - 1R1W
   * - Packet descriptors
     - 6
     - 1,024 x about 200
     - 1R1W
   * - Queue links (next page and length)
     - 6
     - 1,024 x 24
     - 1R1W
   * - SPI tables (2)
     - 2
     - 2,048 x 4 entries
     - 1RW
   * - Cache tags (valid and version bits, pin counts and the 32 overflow tags stay in flops)
     - 3
     - 128 x 224 (8 ways)
     - 1R1W
   * - Crypto context
     - 3
     - 1,056 x about 3,200
     - 1RW
   * - Fill buffer
     - 3
     - 512 x 512
     - 1R1W
   * - Outbound sequence numbers
     - 9
     - 1,056 x 64
     - 1R1W
   * - Outbound lease ends
     - 9
     - 1,056 x 142
     - 1R1W
   * - Inbound windows
     - 9
     - 1,056 x 1,088
     - 1RW
   * - Lifetime counters
     - 11
     - 1,056 x 128
     - 1R1W
   * - Per-SA statistics
     - 11
     - 1,056 x about 512
     - 1R1W
   * - Old-context table
     - 3
     - 4 x 3,112
     - 1R1W

Verification
------------

The testbench is SystemVerilog with behavioral models of the MAC client with
random backpressure, the host DMA, host memory (an AXI slave with 200 to 2,000
cycles of read latency, out of order across IDs), the command driver and an
IPsec peer. One transaction-level model written from the interface specification (``doc/interface.rst``) is the
reference for which packets leave, in what order, with which sequence numbers
and drop reasons, and for every counter and event. Ciphertexts, ICVs and
decapsulated packets are generated at test time by scapy's ESP
SecurityAssociation and the cryptography package's AESGCM, and the testbench
reads them. The lanes, the SPI table, the context cache and commit have unit
testbenches of their own.

Two Murphi models are run by ``make model`` outside CI. The first covers the
context protocol (miss, fill, eviction, write-back, command lock, update swap,
delete and flush), where a message that a state does not expect is an error.
The second covers one SA from dispatch through the lanes to commit, cycle by
cycle with its tables. Formal proofs at small sizes cover per-SA order in
commit, DRR progress within a stated bound and conservation of buffer pages and
quota. ``make model`` has been run and both models pass. The formal proofs have
not been run yet.
