Interface specification
=======================

Maceio-IPsec encrypts the frames that the host sends and decrypts and checks
the frames that arrive from the wire. It sits between a 100GbE MAC client and
the host packet DMA, and it has four AXI4-Stream ports, an AXI4 master for host
memory and an AXI4-Lite register port. One clock and one synchronous reset serve
the whole engine.

This document is what you build the reference model and the tests from. Every
code, offset and reset value given here is the one in ``mcx_pkg`` and in
``include/mcx_regs.h``. Where this document and the RTL disagree, the RTL is
fixed unless the document is shown to be wrong.

Conventions
-----------

* A beat is 64 bytes. Byte *i* of a beat is on ``tdata[8i+7:8i]``, and the
  first byte of a frame is byte 0 of its first beat. ``tkeep`` is all ones on
  every beat but the last, whose ``tkeep`` is contiguous from bit 0.
* Frames on the streams carry no FCS. The MAC client adds and strips it.
* Records in host memory are little-endian for integer fields. Keys, salts,
  IP addresses, hash subkeys and round keys are byte strings stored in the
  order they appear on the wire or in the AES state, byte 0 first. An IPv4
  address fills bytes 0 to 3 of a 16-byte address field and bytes 4 to 15 are
  zero. Inside the engine an address is a 128-bit value (``ip_addr_t``) whose
  bits 127:120 hold byte 0, so an IPv4 address is bits 127:96.
* Reserved fields are written as zero by the engine and must be written as zero
  by the driver. The engine ignores them on read.
* A cycle is one period of ``clk`` (2,353 ps at 425 MHz).

Ports
-----

.. csv-table::
   :header: Port, Direction, Width, Description
   :widths: 28 10 8 54

   ``clk``, in, 1, "Engine clock, 425 MHz"
   ``rst_n``, in, 1, "Synchronous reset, active low"
   ``host_in_tdata``, in, 512, Host ingress (outbound plaintext frames from the DMA)
   ``host_in_tkeep``, in, 64,
   ``host_in_tlast``, in, 1,
   ``host_in_tuser``, in, 25, See `Host ingress sideband`_
   "``host_in_tvalid``, ``host_in_tready``", "in, out", "1, 1",
   ``net_out_tdata``, out, 512, Network egress (outbound ESP and bypass frames to the MAC)
   ``net_out_tkeep``, out, 64,
   ``net_out_tlast``, out, 1,
   ``net_out_tuser``, out, 7, See `Network egress sideband`_
   "``net_out_tvalid``, ``net_out_tready``", "out, in", "1, 1",
   ``net_in_tdata``, in, 512, Network ingress (inbound frames from the MAC)
   ``net_in_tkeep``, in, 64,
   ``net_in_tlast``, in, 1,
   ``net_in_tuser``, in, 8, See `Network ingress sideband`_
   "``net_in_tvalid``, ``net_in_tready``", "in, out", "1, 1",
   ``host_out_tdata``, out, 512, "Host egress (decrypted, bypass and exception frames to the DMA)"
   ``host_out_tkeep``, out, 64,
   ``host_out_tlast``, out, 1,
   ``host_out_tuser``, out, 26, See `Host egress sideband`_
   "``host_out_tvalid``, ``host_out_tready``", "out, in", "1, 1",
   ``m_axi_aw*``, out, , "``awid`` (6), ``awaddr`` (64), ``awlen`` (8), ``awsize`` (3), ``awburst`` (2), ``awvalid``, and ``awready`` in"
   ``m_axi_w*``, out, , "``wdata`` (512), ``wstrb`` (64), ``wlast``, ``wvalid``, and ``wready`` in"
   ``m_axi_b*``, in, , "``bid`` (6), ``bresp`` (2), ``bvalid``, and ``bready`` out"
   ``m_axi_ar*``, out, , "``arid`` (6), ``araddr`` (64), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2), ``arvalid``, and ``arready`` in"
   ``m_axi_r*``, in, , "``rid`` (6), ``rdata`` (512), ``rresp`` (2), ``rlast``, ``rvalid``, and ``rready`` out"
   "``s_axil_aw*``, ``s_axil_w*``", in, , "``awaddr`` (16), ``awvalid``, ``wdata`` (32), ``wstrb`` (4), ``wvalid``, with ``awready`` and ``wready`` out"
   ``s_axil_b*``, out, , "``bresp`` (2), ``bvalid``, and ``bready`` in"
   "``s_axil_ar*``, ``s_axil_r*``", "in, out", , "``araddr`` (16), ``arvalid``, ``arready``, ``rdata`` (32), ``rresp`` (2), ``rvalid``, ``rready``"

The AXI4 master issues INCR bursts of full 64-byte beats (``axsize`` = 6) that
never cross a 4 KiB boundary. Only the MSI write and the lease write (see
`Sequence lease`_) have partial strobes. The data beats of a write are offered
only after its address has been accepted. Bit 5 of ``arid`` names the reader
(0 context fill, 1 command fetch) and bits 4:0 the request. The engine relies
on ordering only within one ID, so the memory may return different IDs in any
order and may interleave the read beats of different IDs. Read data is never
held off, because ``rready`` is high except in reset and in the first cycle
after it. A response other than OKAY sets ``STATUS.MEM_ERROR``.

Stream sideband
---------------

Every stream carries a start-of-frame bit (``sof``) in the top bit of
``tuser``, asserted on the first beat of every frame and on no other beat. The
other ``tuser`` fields are sampled on the ``sof`` beat and ignored on later
beats of an ingress frame. An egress port drives them on every beat of a
frame.

Host ingress sideband
~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: Bits, Field, Meaning
   :widths: 14 16 70

   24, ``sof``, First beat of a frame
   23:18, ``tenant``, Tenant that owns the frame
   17:4, ``sa``, SA index for an apply frame
   3, ``sa_valid``, ``sa`` holds an SA. Clear with policy apply means a null SA.
   2:1, ``policy``, "0 apply, 1 bypass, 2 discard, 3 is treated as discard"
   0, ``error``, The DMA marks the frame bad. Sampled on the ``tlast`` beat as well.

Network egress sideband
~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: Bits, Field, Meaning
   :widths: 14 16 70

   6, ``sof``, First beat of a frame
   5:0, ``tenant``, Tenant of the frame

Network ingress sideband
~~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: Bits, Field, Meaning
   :widths: 14 16 70

   7, ``sof``, First beat of a frame
   6:1, ``tenant``, "Tenant, assigned upstream from the port or VLAN"
   0, ``error``, The MAC marks the frame bad (FCS or PHY error). Sampled on the ``tlast`` beat as well.

Host egress sideband
~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: Bits, Field, Meaning
   :widths: 14 16 70

   25, ``sof``, First beat of a frame
   24:19, ``tenant``, Tenant of the frame
   18:5, ``sa``, "SA index that decrypted the frame, zero otherwise"
   4, ``sa_valid``, Set only with status 0
   3:0, ``status``, "Host egress status, see below"

.. csv-table::
   :header: Code, Name, Frame delivered
   :widths: 10 26 64

   0, ``DECRYPTED``, "Inbound ESP frame that passed ICV, trailer and replay checks"
   1, ``BYPASS``, "Inbound frame that is not ESP, under tenant default bypass"
   2, ``EXC_NULL_SA``, "Outbound apply frame with a null SA, under tenant default exception"
   3, ``EXC_NON_ESP``, "Inbound frame that is not ESP, under tenant default exception"
   4, ``EXC_IKE``, "Inbound UDP 4500 frame with the non-ESP marker or a NAT keepalive, under tenant default exception"
   5, ``EXC_OUTBOUND``, "Outbound apply frame that the engine cannot protect (not IP, or an IP fragment under a transport SA), under tenant default exception"

Exception frames are delivered exactly as they arrived.

Clock and reset
---------------

The engine has one clock domain. ``rst_n`` is sampled on the rising edge of
``clk``, and one cycle low is a full reset. While it is low, every
``tready`` and ``tvalid`` output, every AXI4 ``valid`` and ``ready`` output and
every AXI4-Lite ``ready`` and ``valid`` output is low, so no port accepts or
offers a transfer.

The AXI interconnect on the memory port must be reset together with the engine,
as AXI requires. No response to a request issued before a reset may arrive
after it, and the host memory model drops every outstanding transaction when
reset is asserted.

A reset loses everything held on chip:

* every frame, packet and event in the engine, including frames half received
  or half sent on any stream,
* the command being executed and any fetched command without a completion,
* the context cache, including dirty lines, windows and counters not yet
  written back,
* the SPI tables, all tenant settings and all per-tenant counters,
* every register, which returns to its reset value.

Host memory is not touched, so the rings and the context table survive. A
command whose completion was not written may have changed a record. The epoch
rule makes every record written before the reset invalid.

Epoch rule
~~~~~~~~~~

Every context record holds the value of ``CTX_EPOCH`` under which it was
written. A fill that finds a record whose valid byte is zero or whose epoch
differs from ``CTX_EPOCH`` treats the SA as invalid. After every reset the
driver must, in this order:

#. write ``CTX_EPOCH`` with a value not used since the context table was
   last cleared,
#. program the ring, context and MSI registers,
#. issue TENANT_SET for every tenant and SA_ADD for every SA, with fresh keys,
#. set ``CONTROL.ENABLE``.

A window or sequence number that lived only in the cache is therefore never
revived under its old key. Before first use the driver must clear the valid
byte of every record in the context table.

First cycle after reset
~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: Port, Access in the first cycle after ``rst_n`` rises
   :widths: 24 76

   AXI4-Lite, Accepted as in any later cycle. A read returns the reset value.
   Host and network ingress, "Not accepted. ``tready`` stays low until ``CONTROL.ENABLE`` is set, so the beat is held by the sender."
   Host and network egress, ``tvalid`` is low. There is nothing to send.
   AXI4 master, No request is issued until a doorbell is written or traffic is enabled. The reset interconnect can deliver no response.

After reset the engine clears its free list, SPI tables and cache tags, and
sets ``STATUS.READY`` when done, within 4,096 cycles. Until then the ingress
ports stay closed and no command is fetched, even if ``CONTROL.ENABLE`` is set
or a doorbell is written.

Start of frame
~~~~~~~~~~~~~~

A beat with ``sof`` while a frame is open on the same ingress port ends the open
frame as truncated and starts a new frame with that beat. The truncated frame
is counted under ``MALFORMED``. A frame also ends at ``tlast``. An ingress port
discards every beat that arrives outside a frame without ``sof``, and does not
count it. Egress ports set ``sof`` on the first beat of every frame, so a
receiver that sees ``sof`` with a frame open drops the unfinished frame.

Clearing ``CONTROL.ENABLE`` takes effect at the next frame boundary of each
ingress port. A frame already open is received to its ``tlast`` first.

Frame formats
-------------

The parser accepts the following headers in this order. Anything else makes
the frame not ESP, and an inbound frame that is not ESP takes the tenant
default.

.. csv-table::
   :header: Layer, Accepted
   :widths: 26 74

   Ethernet, "Destination, source and EtherType, with up to two VLAN tags (802.1Q TPID 0x8100, 802.1ad TPID 0x88a8, in either position)"
   IPv4, "Version 4, IHL 5 to 15 (options are skipped), header checksum checked"
   IPv6, "Up to five extension headers of the types hop-by-hop (0), routing (43), fragment (44) and destination options (60), in any order, before the upper layer. A sixth is ``MALFORMED``. A fragment header ends the chain. Its next header is the last one, and what follows it is not parsed and counts neither against the five nor against the parse window."
   UDP, "Destination port 4500 over IPv4 or IPv6, carrying ESP, the non-ESP marker or a NAT keepalive"
   ESP, "Protocol or next header 50, or inside UDP 4500"

Every header up to and including the ESP header and IV (inbound) or the
upper-layer ports (outbound) must lie within the first 256 bytes of the frame.
A frame whose headers run past that parse window is counted under ``WINDOW``.
A frame shorter than its own headers, an IPv4 header with IHL below 5, or an IP
length larger than the frame is counted under ``MALFORMED``. Bytes past the IP
length (Ethernet padding) are ignored and are left out of the UDP checksum. A
packet that is protected or verified is cut at the end of its IP packet before
a lane reads it, so the padding is neither encrypted nor taken as the ICV.
Bypass and exception frames leave with their full length. The longest ingress
frame is 9,216 bytes, and a longer frame is ``MALFORMED``.

On UDP port 4500 a payload that starts with four zero bytes (the non-ESP marker)
or is the single byte 0xff (a NAT keepalive) is not ESP and is delivered with
status ``EXC_IKE`` under the exception default. An IPv4 packet with MF set or
a nonzero offset, and an IPv6 packet with a fragment header anywhere in its
chain, is a fragment. A fragment has no ports and is never ESP, because
reassembly is not supported, so an inbound fragment takes the tenant default
with status ``EXC_NON_ESP``.

Only inbound frames are examined for ESP, UDP 4500, the SPI, the sequence
number and the IV. An outbound frame that already carries ESP is protected
like any other IP packet.

UDP checksums
~~~~~~~~~~~~~

.. csv-table::
   :header: Outer IP, Outbound (sent), Inbound (received)
   :widths: 18 41 41

   IPv4, Zero, "Zero is accepted. A nonzero checksum is checked, and a wrong one is counted under ``UDP_CSUM``."
   IPv6, "Computed over the pseudo-header, UDP header, ESP header, IV, ciphertext, trailer and ICV. The pseudo-header takes the final destination, see below.", Checked. Zero or a wrong value is counted under ``UDP_CSUM``.

The inbound check covers every UDP datagram that is not a fragment, whatever
its ports, so a frame that goes on to bypass or exception is also counted
under ``UDP_CSUM`` when its checksum is wrong. UDP checksums of outbound frames
from the host are never checked. An outbound frame under an IPv6 SA with UDP
encapsulation is never cut through, because its checksum is known only after
the ICV.

The destination address of an outbound IPv6 pseudo-header is that of the frame's
own header, or that of the final destination when the frame has a routing
header with segments left not zero (RFC 8200, section 8.1). The final
destination is read from routing headers of these types:

.. csv-table::
   :header: Routing type, Final destination
   :widths: 30 70

   0, The last address
   2, The home address
   4 (segment routing), Segment list [0]

In transport mode with UDP encapsulation, a frame whose routing header has
segments left not zero and is of another type takes the tenant default with
status ``EXC_OUTBOUND``, as a fragment does. When several routing headers have
segments left not zero, the last one decides.

Packet classification
---------------------

An outbound frame is classified from ``host_in_tuser`` and the tenant settings.
The first matching row decides.

.. csv-table::
   :header: Condition, Action
   :widths: 40 60

   ``policy`` discard, "Dropped, ``POLICY``"
   ``policy`` bypass, Sent unchanged to network egress
   ``sa_valid`` clear, "``NULL_SA`` event, then the tenant default with status ``EXC_NULL_SA``"
   "Frame not IPv4 or IPv6, an IP fragment with a transport SA, or an IPv6 routing header that the engine does not read with a UDP-encapsulated transport SA (see `UDP checksums`_)", Tenant default with status ``EXC_OUTBOUND``
   ``sa`` outside the tenant's SA range, "Dropped, ``OWNERSHIP``"
   Otherwise, Apply. Looked up in the context cache by ``sa``.

An inbound frame that is ESP is looked up by tenant and SPI. A frame that is
not ESP takes the tenant default with status ``EXC_NON_ESP`` or ``EXC_IKE``.
The tenant default is one of these:

.. csv-table::
   :header: Default, Code, Action
   :widths: 20 10 70

   ``BYPASS``, 0, "Outbound to network egress unchanged, inbound to host egress with status ``BYPASS``"
   ``DROP``, 1, "Dropped, ``DEFAULT``"
   ``EXCEPTION``, 2, To host egress unchanged with the status of the row above

The fragment and routing header tests of a transport SA need the SA's mode, so
they are made at dispatch, after the ownership checks (see `Drop checks`_),
with the same outcome.

SPI table
~~~~~~~~~

Inbound SAs are held in two tables of 2,048 buckets with four entries each.
The key is five bytes, the SPI least significant byte first followed by the
tenant in the fifth byte. Table 0 is indexed by the low 11 bits of its CRC-32
(as computed by zlib's ``crc32``) and table 1 by the low 11 bits of its
CRC-32C (Castagnoli). An entry may sit in either of its two buckets.

SA_ADD places the SPI in a free entry of either bucket. When both are full, a
breadth-first search over at most 64 buckets looks for a path along which
entries move to their other bucket. An insert whose nearest free place is at
most two moves away always succeeds. Whether a place three moves away is found
is free, a longer path is never used, and a failed search completes the
command with ``TABLE_FULL``. The insert gets at least one table cycle in four,
so inbound traffic cannot hold it off.

ESP processing
--------------

The engine implements AES-GCM with a 16-byte ICV (RFC 4106) and AES-GMAC
(RFC 4543), with 128-bit and 256-bit keys, and ChaCha20-Poly1305 (RFC 7634)
with a 256-bit key. An SA has one suite for its whole life. Its code is made of
bit 4 and bits 1:0 of the ``suite_mode`` byte of the command and the record.

.. csv-table::
   :header: Code, ``suite_mode`` bit 4, ``suite_mode`` bits 1:0, Suite, Key
   :widths: 8 16 18 36 22

   0, 0, 0, AES-GCM-128, 16 bytes
   1, 0, 1, AES-GCM-256, 32 bytes
   2, 0, 2, AES-GMAC-128, 16 bytes
   3, 0, 3, AES-GMAC-256, 32 bytes
   4, 1, 0, ChaCha20-Poly1305, 32 bytes

Bit 4 with bits 1:0 not zero is no suite, and SA_ADD refuses it with
``BAD_FIELD``. ChaCha20-Poly1305 has no authentication-only variant.

.. csv-table::
   :header: Item, Rule
   :widths: 22 78

   IV, "8 bytes. Outbound it is the 64-bit sequence number, big-endian. Inbound it is the IV carried in the packet, whatever its value."
   Nonce, "Salt (4 bytes) followed by the IV (8 bytes), for every suite"
   AAD, "SPI and the 32-bit sequence number (8 bytes), or with ESN the SPI, the high 32 bits and the low 32 bits (12 bytes)"
   GMAC, "The AAD is followed by the IV, the payload, the padding, the pad length and the next header, all authenticated as AAD. Nothing is encrypted."
   Padding, "Outbound, the fewest bytes (0 to 3) that make payload, padding, pad length and next header a multiple of 4 bytes, with values 1, 2, 3. Inbound, any pad length is accepted whose pad bytes are 1, 2, 3 and so on and which fits in the payload."
   Next header, Tunnel mode 4 (IPv4 inner) or 41 (IPv6 inner). Transport mode carries the original protocol.
   ICV, "16 bytes, last in the frame"

Outbound tunnel mode keeps the Ethernet header and VLAN tags of the frame,
changes the EtherType to that of the outer header and encrypts the whole inner
IP packet. The outer header is built as follows.

.. csv-table::
   :header: Outer field, Value
   :widths: 22 78

   IPv4, "IHL 5, DSCP from the SA, ECN copied from the inner header, identification 0, DF set, TTL from the SA, protocol 50 or 17, addresses from the SA, checksum computed"
   IPv6, "Traffic class from the SA DSCP and the inner ECN, flow label 0, hop limit from the SA TTL, next header 50 or 17, addresses from the SA"
   UDP, "Ports from the SA, length computed, checksum as above"

Outbound transport mode inserts the UDP header (if any), ESP header and IV
after the IPv4 header and its options, or after the last hop-by-hop or routing
header of the IPv6 chain (after the fixed header when it has neither).
Everything after that point is encrypted, so a destination options header stays
in clear before the last routing header and is encrypted after it. The
protocol or next header field, the IP length and the IPv4 checksum are
rewritten.

Inbound tunnel mode removes the outer IP, UDP and ESP headers, the IV, the
trailer and the ICV, and sets the EtherType to that of the inner header.
Inbound transport mode removes the UDP and ESP headers, the IV, the trailer and
the ICV, writes the next header into the IPv4 protocol field or into the IPv6
next header field that named ESP or UDP (the last one of the extension chain),
and rewrites the IP length and the IPv4 checksum. An inbound tunnel frame whose
next header is not 4 or 41 fails the trailer check.

The largest egress frame is 9,216 bytes plus the outbound overhead, which is at
most 85 bytes (IPv6, UDP, ESP header, IV, 3 pad bytes, trailer and ICV).

ChaCha20-Poly1305
~~~~~~~~~~~~~~~~~

A ChaCha20-Poly1305 SA uses the AEAD construction of RFC 8439 section 2.8 with
the 32-byte key of the SA and the 12-byte nonce above. The ChaCha20 state takes
the key, the block counter and the nonce as little-endian words, as RFC 8439
section 2.3 describes. Block 0 of the keystream gives the one-time Poly1305
key, *r* from its bytes 0 to 15 and *s* from bytes 16 to 31. The payload, the
padding, the pad length and the next header are encrypted from block 1 on.

Poly1305 covers, in this order, the AAD, zeros up to a multiple of 16 bytes,
the ciphertext, zeros up to a multiple of 16 bytes, then the AAD length and the
ciphertext length in bytes as 64-bit little-endian numbers. The ICV is the
16-byte tag. Outbound it is computed over the ciphertext that the engine
writes, inbound over the ciphertext as received. The IV, AAD, padding, next
header and ICV rules of the table above apply unchanged.

Cut-through egress
~~~~~~~~~~~~~~~~~~

Inbound frames are sent to host egress only after verification and are sent
from fully written buffer pages. Outbound frames may start on network egress
before the lane has finished. Network egress first picks the oldest released
frame whose output is fully written, and starts it once four of its cells (or
all of them, if fewer) have been read. When no such frame waits, it starts the
oldest released frame cut-through as soon as its first output cell is written
and then follows the lane, which works on one packet at a time.

A lane produces 16 bytes per cycle, so a cut-through frame leaves at about one
beat every four cycles, with ``tvalid`` low between beats. Bank contention can
lengthen a gap. The last beat carries the ICV, which exists only once the last
block has been authenticated, so it can follow the beat before it by up to 48
cycles in either suite. A MAC-side FIFO that must not underrun at 100 Gb/s
(29.4 bytes per cycle) has to hold about 46 % of a frame plus 770 bytes for
that tail before starting it. For the largest frame that is 5,000 bytes, and a
frame shorter than that is started at its ``tlast``.

Sequence numbers, replay and lifetimes
--------------------------------------

Outbound sequence numbers
~~~~~~~~~~~~~~~~~~~~~~~~~

The first packet of an SA after SA_ADD gets sequence number 1. Numbers are
assigned at dispatch in the order in which the SA's packets arrived at host
ingress, and a packet dropped before dispatch takes no number, so the numbers
sent on one SA rise by one with no gaps. A packet that a dispatch check stops
(``OWNERSHIP`` through ``HARD_LIFE`` in the dispatch order below, the fragment
test included) takes no number either and charges no lifetime.

Without ESN the last number sent is 2^32 - 1. The packet that would take 2^32
is dropped under ``SEQ_OVERFLOW``, the SA expires hard and one ``SEQ_OVERFLOW``
event is written. Every later packet of the SA is dropped under ``HARD_LIFE``.
With ESN the same applies at 2^64 - 1.

Sequence lease
~~~~~~~~~~~~~~

The sequence number of an outbound SA in host memory is a lease. A fill reads
the stored value *S*, writes *S* + ``SEQ_LEASE`` back and issues no number until
that write has its response. Numbers *S*, *S* + 1 and so on are then issued.
SA_ADD also writes a lease before the first number is issued. Once half of a
lease has been issued, the engine writes the old end plus ``SEQ_LEASE`` as the
next lease. A lease end past 2^64 - 1 is stored as 0 and is never renewed. A
write-back on eviction stores the next number to issue, so an eviction leaves
no gap. Only a reset (whose records the epoch rule invalidates) can leave one.

A lease write holds up only the SA that needs it, because no packet waits at
dispatch for one:

* The packets of an SA whose fill or SA_ADD lease write has no response yet
  wait in the scheduler, beside the tenant's outbound queue, with every later
  packet of the same SA. When the response arrives they join the end of the
  queue in arrival order. The tenant's other SAs and every other queue go on.
* An outbound packet that meets *E*, the end of the acknowledged lease, is
  parked beside its tenant's outbound queue and takes no number. Every later
  packet of its SA is parked behind it, whether it reaches dispatch or
  arrives from the cache afterwards. Once the renewal has its response and
  every packet of the SA that was already queued when the first one parked
  has passed dispatch, the parked packets join the end of the queue in arrival
  order and take the new numbers. The tenant's other SAs, its inbound queue
  and every other queue go on.
* When an outbound packet is given number *n* with *E* - *n* <= 10 while the
  renewal has no response yet, the later arrivals of its SA are parked in the
  same way from then on, so fewer of them reach dispatch only to be parked.
  The packets already queued take the remaining numbers.

An error response ends the wait as well, and the SA's packets are then dropped
as `Memory errors`_ describes. A parked packet is read, charged to its queue's
deficit and token bucket and checked again when DRR picks it again, so parking
costs its tenant that packet's bytes a second time. Its in-flight bytes are
returned when it is parked.

Renewals go ahead of fill leases. The lease write queue holds 16 writes, and
a fill or SA_ADD lease is queued only while at least nine places are free, so
fill leases never take the seven places kept for renewals (the other two cover
writes being pushed). A fill that writes no lease never waits for a place. A renewal that finds no place waits in a list of 16
renewals in front of the queue, and no fill lease is queued while any renewal
waits, so misses of any tenant can never keep a renewal out. A renewal that
finds that list full is tried again at the next read of its SA. The scheduler keeps 32 lease-end holds, each for one SA. A
packet waits at dispatch, which holds every queue, only when it meets its
lease end while all 32 hold other SAs. A packet that meets its lease end with
no renewal in flight, because the list of waiting renewals was full, is parked
all the same but given back without waiting for a response, and reads the
lease again when it is picked again.

A lease write is one beat at ``CTX_BASE`` + 1,024 x SA index + 448 with the
strobes of bytes 56 to 63 set, which is ``seq_lease`` at record offset 504.

ESN inference
~~~~~~~~~~~~~

For an inbound ESN SA the high 32 bits are inferred at dispatch as in RFC 4303,
Appendix A. With window size *W*, window top *T* = *Th* || *Tl* and received
low half *Sl*:

.. csv-table::
   :header: Case, *Sl* >= *Tl* - *W* + 1 (mod 2^32), Otherwise
   :widths: 34, 33, 33

   *Tl* >= *W* - 1, *Sh* = *Th*, *Sh* = *Th* + 1
   *Tl* < *W* - 1, *Sh* = *Th* - 1, *Sh* = *Th*

The inferred *Sh* is used in the AAD. A wrong guess makes the ICV fail, and the
packet is counted under ``ICV``. When *Th* is 0 in the second row, *Sh* would
be negative and the packet is a replay. Without ESN, *Sh* is zero.

Replay window
~~~~~~~~~~~~~

An inbound SA has a window of *W* packets, 32 to 1,024, and keeps the highest
accepted number *T* (0 after SA_ADD) and a bitmap. A full sequence number *S*
is a replay when *S* is 0, when *S* + *W* <= *T*, or when *S* <= *T* and its
bit is set.

The window is checked twice. The pre-check at dispatch drops a replay before it
reaches a lane. The commit-time check runs again on the current window, after a
good ICV and trailer, because an earlier packet of the same SA may have
committed in between. Only a packet that passes the commit-time check updates
the window. If *S* > *T*, the bits from *T* + 1 to *S* are cleared, *T* becomes
*S* and the bit of *S* is set. Otherwise the bit of *S* is set. A packet that
fails ICV or the trailer check never changes the window. Both checks count
under ``REPLAY``.

Lifetimes
~~~~~~~~~

Every SA has soft and hard limits in bytes and in packets. A packet charges its
frame length as received at the ingress port, less any Ethernet padding after
the IP packet, and one packet.

Outbound packets are charged at dispatch, after every dispatch check has
passed. A packet that would take a count past a hard limit is dropped under
``HARD_LIFE``, the SA expires and one ``HARD_LIFE`` event is written. The
outbound counts therefore never exceed the hard limits.

Inbound packets are charged at commit, and only if they pass ICV, trailer and
replay checks, so forged packets never charge an SA. The commit that takes a
count to or past a hard limit delivers its packet, expires the SA and writes one
``HARD_LIFE`` event. Packets of the SA already dispatched still commit, are
delivered and are charged, and later packets are dropped at dispatch under
``HARD_LIFE``. Dispatch sees the expiry from the cycle after the commit that
causes it. With byte limit *Lb*, packet limit *Lp*, in-flight limit *F*
(``INFLIGHT_IN``) and 256 commit tags, the inbound counts are bounded by:

* bytes <= *Lb* + *F* + 9,216
* packets <= *Lp* + 255

Soft limits raise a ``SOFT_LIFE`` event in both directions (see `Events`_). A
limit of zero is disabled.

Ordering
--------

Packets of one SA leave in the order in which they arrived at the engine.
Packets of different SAs, and bypass or exception packets of different tenants
or directions, may pass one another. Bypass and exception packets of one tenant
and direction keep their order among themselves. A frame that takes the tenant
default at dispatch (an outbound IP fragment under a transport SA, or an
outbound IPv6 frame whose routing header the engine does not read, under a
transport SA with UDP encapsulation) is a packet of its SA. It keeps its place
among the packets of that SA, protected packets included, and may pass the
tenant's other bypass and exception packets. A packet dropped anywhere keeps
its place, so a drop never reorders the survivors.

An outbound packet is released to egress once its predecessor on the SA is
done and its first output cell is written. It is done for its successor when
it is chosen for release with its output fully written, when egress starts
sending it, or when it commits. Fully written packets are sent in release
order. A later packet of the SA can therefore never be sent before an earlier
one.

One SA can carry the line rate in each direction. Its packets are spread over
the lanes, so several of them are encrypted or decrypted at once, and they
leave in order behind one another.

Commits of one SA, with their statistics and lifetime charges, follow arrival
order in both directions. A packet dispatched after every earlier packet of its
SA has committed waits for nothing, however long the SA has been idle.

Drop checks
~~~~~~~~~~~

Where several reasons apply, the first one in this order decides:

#. ingress reasons, in the order of the ingress table,
#. ``FLUSHED``, for a frame of a tenant being flushed,
#. classification (``POLICY``, ``DEFAULT``, ``OWNERSHIP``),
#. lookup (``UNKNOWN_SPI``, or ``SA_INVALID`` for a record that is invalid,
   of another epoch or deleted, whose packets pin nothing),
#. dispatch: ``OWNERSHIP`` (context of another tenant), the fragment and
   routing header tests of a transport SA (tenant default with status
   ``EXC_OUTBOUND``, a ``DEFAULT`` drop under default drop), ``DST_MISMATCH``,
   ``SA_INVALID`` (deleted, or direction other than the packet's),
   ``HARD_LIFE`` (SA expired), ``REPLAY`` (pre-check), ``SEQ_OVERFLOW``,
   ``HARD_LIFE`` (limit reached),
#. commit: ``ICV``, ``PADDING``, ``REPLAY``.

The destination check compares the outer destination address of an inbound
packet, in tunnel and in transport mode, with the SA's tunnel destination. An
IPv4 packet matches only an address with bytes 4 to 15 zero.

Accounting
----------

Every frame that starts at an ingress port is counted under exactly one
ingress reason. Reason 0 means accepted, and every accepted packet is either
sent once on an egress port or counted under exactly one drop reason. A frame
is counted in the direction of the port it arrived on, whichever port it leaves
by. You can check, per direction and once the engine is idle:

* frames seen = sum of the ingress counters
* accepted = packets sent + sum of the drop counters

Ingress reasons
~~~~~~~~~~~~~~~

Ingress reasons are counted per direction in registers. No tenant is charged,
because the frame never became a packet.

.. csv-table::
   :header: Code, Name, Frame
   :widths: 8 20 72

   0, ``OK``, Accepted
   1, ``MAC_ERROR``, ``error`` set on the ``sof`` or ``tlast`` beat
   2, ``MALFORMED``, "Truncated by ``sof``, shorter than its headers, longer than 9,216 bytes, with more than five IPv6 extension headers, with an IPv4 IHL below 5 or an IP length larger than the frame, or with an inbound UDP length other than its IP payload"
   3, ``WINDOW``, Headers past the 256-byte parse window
   4, ``IPV4_CSUM``, Wrong IPv4 header checksum
   5, ``UDP_CSUM``, "Wrong UDP checksum, see `UDP checksums`_"
   6, ``BUF_FULL``, "No page could be granted under the tenant's quota, minimum, the shared pool or the direction's reserve"

Drop reasons
~~~~~~~~~~~~

Drops are counted per tenant and direction, and also per SA where the SA is
known and belongs to the tenant.

.. csv-table::
   :header: Code, Name, Per SA, Packet
   :widths: 8 20 12 60

   1, ``POLICY``, no, Outbound with policy discard
   2, ``DEFAULT``, no, "Tenant default drop (null SA, not ESP, not protectable)"
   3, ``UNKNOWN_SPI``, no, "Inbound ESP whose tenant and SPI are in no SPI table. No event, and not counted in drop summaries."
   4, ``DST_MISMATCH``, yes, Inbound destination differs from the SA
   5, ``OWNERSHIP``, no, Outbound SA outside the tenant's range or owned by another tenant
   6, ``SA_INVALID``, no, "SA record invalid, of an old epoch, deleted, or of the other direction, or its context fill had an error response"
   7, ``HARD_LIFE``, yes, SA expired or hard limit reached
   8, ``SEQ_OVERFLOW``, yes, Outbound sequence number would wrap
   9, ``REPLAY``, yes, Replay at pre-check or at commit
   10, ``ICV``, yes, ICV mismatch
   11, ``PADDING``, yes, "Pad bytes not 1, 2, 3 and so on, pad length past the payload, or a tunnel next header other than 4 or 41"
   12, ``FLUSHED``, "yes, after lookup", Dropped by FLUSH

The packets-sent and bytes-sent counters include bypass and exception frames
for the tenant, and only protected frames for an SA. Bytes sent are the egress
frame length. Every counter is 64 bits, wraps, and is never cleared except by
reset (per tenant) or SA_ADD (per SA).

Host memory
-----------

The engine reads commands from a command ring, writes completions to a
completion ring and events to an event ring, and keeps one context record per
SA index in the context table. A ring whose ``SIZE`` register holds *k* (0 to
16) has *N* = 2^k records. Producer and consumer indices count modulo 2 *N*, so
the ring is empty when they are equal and full when they differ by *N*. Record
*i* lies at the ring base plus (*i* mod *N*) times the record size.

.. csv-table::
   :header: Area, Record, Base alignment, Written by
   :widths: 20 14 16 50

   Command ring, 128 bytes, 128 bytes, Driver. The engine advances ``CMD_CONS`` as it fetches.
   Completion ring, 128 bytes, 128 bytes, Engine. The driver advances ``CPL_CONS``.
   Event ring, 64 bytes, 64 bytes, Engine. The driver advances ``EVT_CONS``.
   Context table, "1,024 bytes", 1 KiB, "Engine only, at ``CTX_BASE`` + 1,024 x SA index"

Ring bases and sizes may be written only after reset and before the ring is
first used. The driver writes commands into the ring and then writes the new
producer index to ``CMD_PROD``. The engine fetches every command from
``CMD_CONS`` up to ``CMD_PROD`` in ring order, executes them one at a time and
writes one completion for each, in the same order. A command starts only when
its completion has a free entry. The engine advances ``CPL_PROD`` after the
completion write has its response, even an error response, which also sets
``STATUS.MEM_ERROR``. A command whose fetch has an error response completes
with ``MEM_ERROR``.

Memory errors
~~~~~~~~~~~~~

A read beat or a write response of SLVERR or DECERR is an error response.
Every error response sets ``STATUS.MEM_ERROR``. The engine does not repeat a
failed access, except that a failed event slot is written again by an
``EVENTS_LOST`` record. Beyond that the engine acts as follows for each access.

.. csv-table::
   :header: Access, Engine action
   :widths: 22 78

   Context fill read, "Nothing is installed and nothing is written back. Every packet waiting on the fill is dropped under ``SA_INVALID``. One ``MEM_ERROR`` event with access code 1 names the SA and the tenant of the packet or command that missed. The next packet of the SA misses again and issues a new fill. A command waiting on the fill completes with ``MEM_ERROR`` and changes nothing."
   "Lease write (at SA_ADD, fill or renewal)", "The SA expires hard at once, as if a hard limit were reached. No sequence number past the end of the last lease that memory acknowledged is issued, so packets of the SA not yet numbered are dropped under ``HARD_LIFE``. One ``MEM_ERROR`` event with access code 2 names the SA and its tenant. No ``HARD_LIFE`` event is written. SA_ADD does not wait for its lease write, so it completes with ``OK`` even when that write fails. The expiry is kept in the record (flags bits 4 and 6), so it outlasts SA_UPDATE and eviction, and only SA_DELETE followed by SA_ADD makes the index usable again."
   Write-back, "The line is freed and the SA index is blocked. One ``MEM_ERROR`` event with access code 3 names the SA. A write-back of SA_DELETE or FLUSH also makes its command complete with ``MEM_ERROR``, after the command has taken effect on chip. See `Blocked SAs`_."
   Command fetch, "The command completes with ``MEM_ERROR``. Its completion holds ``valid`` and the status, and its other fields are undefined. Nothing else changes."
   Completion write, "``CPL_PROD`` advances as after an OKAY response."
   Event write, "The event is lost and counted in ``EVENTS_LOST``. Its slot is written again with an ``EVENTS_LOST`` record that counts it, at once after the failure and, if that write fails too, each time a new event is ready, so a slot that always fails is written at most once for each new event. Records issued after the failed one are kept. ``EVT_PROD`` stops at the failed slot and advances over it and every later record once each has an OKAY response, and records issued meanwhile count against the ring's room as usual."
   MSI write, "Nothing beyond ``STATUS.MEM_ERROR``."

A ``MEM_ERROR`` event is written like every other event and is lost and
counted in the same way when the ring is full.

Blocked SAs
~~~~~~~~~~~

A failed write-back leaves a record in memory that may hold an older window,
lease end or counters, or the valid byte of a deleted SA. The engine keeps one
bit per SA index to stop such a record from being read again. The bit is set
by the failed write-back and cleared only by SA_ADD of the index or by an
SA_DELETE whose own write-back has an OKAY response. While it is set the
engine acts as follows.

.. csv-table::
   :header: Request, Engine action
   :widths: 22 78

   Packet, "Dropped under ``SA_INVALID`` when it misses in the cache. No fill is issued for it."
   SA_DELETE, "Runs as usual. Its fill reads the old record, which holds the tenant, SPI and direction that the delete needs."
   SA_ADD, "Runs as usual, so it completes with ``BAD_CONFIG`` while the record in memory is still valid, and the index stays blocked. After a failed SA_DELETE write-back you must clear the record's valid byte yourself before SA_ADD of the index."
   "SA_UPDATE, STATS_READ by SA", "Complete with ``MEM_ERROR`` and change nothing. They read no record, so a deleted SA that is blocked also gives ``MEM_ERROR`` rather than ``NO_SA``."
   FLUSH, Leaves the bit as it is.

To recover an SA after a ``MEM_ERROR`` event with access code 3, you delete it
and add it again. Reset clears every bit.

Commands
~~~~~~~~

The opcode is byte 0. Fields that an opcode does not use are reserved.

.. csv-table::
   :header: Byte, Size, Field, Meaning
   :widths: 10 8 28 54

   0, 1, ``opcode``, "0 NOP, 1 SA_ADD, 2 SA_UPDATE, 3 SA_DELETE, 4 TENANT_SET, 5 STATS_READ, 6 FLUSH"
   1, 1, ``flags``, "Bit 0 inbound, bit 1 UDP encapsulation, bit 2 ESN, bit 3 STATS_READ by tenant"
   2, 1, ``tenant``, "Tenant issuing the command, 0 to 63"
   3, 1, ``suite_mode``, "Bits 1:0 and bit 4 the suite, see `ESP processing`_. Bits 3:2 the mode (0 tunnel over IPv4, 1 tunnel over IPv6, 2 transport). Bits 7:5 zero."
   4, 4, ``cookie``, Returned in the completion
   8, 2, ``sa``, "SA index, 0 to 16,383"
   10, 2, ``window``, "Replay window in packets, 32 to 1,024 (inbound)"
   12, 4, ``spi``, "SPI, 256 or above"
   16, 32, ``key``, "AES or ChaCha20 key, byte 0 first. A 128-bit AES key uses bytes 16 to 31 of the field (command bytes 32 to 47)."
   48, 4, ``salt``, "Nonce salt, byte 0 first"
   52, 2, ``udp_src``, UDP source port for encapsulation
   54, 2, ``udp_dst``, UDP destination port for encapsulation
   56, 8, ``life_bytes_soft``, Zero disables
   64, 8, ``life_bytes_hard``, Zero disables
   72, 8, ``life_pkts_soft``, Zero disables
   80, 8, ``life_pkts_hard``, Zero disables
   88, 16, ``tunnel_src``, Outer source address (tunnel mode)
   104, 16, ``tunnel_dst``, "Outer destination address. Inbound, the local address checked in both modes."
   120, 1, ``ttl``, Outer TTL or hop limit
   121, 1, ``dscp``, "Outer DSCP, bits 5:0"

TENANT_SET reuses bytes 0 to 7 and places its own fields from byte 8.

.. csv-table::
   :header: Byte, Size, Field, Meaning
   :widths: 10 8 28 54

   8, 1, ``weight``, "DRR weight, 1 to 255"
   9, 1, ``default``, "0 bypass, 1 drop, 2 exception"
   10, 1, ``rate_enable``, Bit 0 enables the token bucket
   11, 1, ``mshr_cap``, "MSHRs the tenant may hold, 1 to 32. It also caps the overflow lines that the tenant's misses hold."
   12, 4, ``rate``, "Bits 15:0, token rate in 1/256 byte per cycle"
   16, 4, ``burst``, "Bits 23:0, bucket depth in bytes"
   20, 4, ``buf_min``, "Bits 10:0, guaranteed buffer pages (256 bytes each). Bit 16 (``buf_min_split``) is 0 to share them between both directions and 1 to keep half of them for each direction, see `Buffer admission`_."
   24, 4, ``buf_quota``, "Bits 10:0, buffer pages the tenant may hold"
   28, 2, ``sa_base``, First SA index of the tenant
   30, 2, ``sa_count``, "Number of SA indices, 0 to 16,384"
   32, 2, ``occupancy_cap``, "Bits 10:0, cache ways the tenant may hold. Overflow lines do not count against it."

The SA ranges of two tenants may overlap. An SA in the overlap belongs to the
tenant that its record names. Every packet and command is judged by its own
tenant against that record, so those of the other tenant are dropped or
completed under ``OWNERSHIP``, each counted under its own tenant, and the
owner's packets, counters, cache line and FLUSH are left as they were.

A rate of 1,882 is about 25 Gb/s at 425 MHz. The token bucket of each of the
tenant's two queues gains ``rate`` x 128 / 256 bytes once every 128 cycles, up
to ``burst``, loses the frame length at dispatch, and makes its queue
ineligible while it is negative. Every TENANT_SET of the tenant refills it to
``burst``. After reset every tenant has weight 1, no rate limit, a buffer quota
and minimum of 0 pages, an empty SA range, both caps zero and the drop default.
Every frame of a tenant is therefore counted under ``BUF_FULL`` until its
TENANT_SET.

Completion
~~~~~~~~~~

.. csv-table::
   :header: Byte, Size, Field, Meaning
   :widths: 10 8 22 60

   0, 1, ``opcode``, Copied from the command
   1, 1, ``status``, Status code
   2, 1, ``tenant``, Copied from the command
   3, 1, ``valid``, Written as 1. The driver may clear it when it consumes the entry and poll it instead of ``CPL_PROD``.
   4, 4, ``cookie``, Copied from the command
   8, 2, ``sa``, Copied from the command
   16, 112, ``counters``, STATS_READ only: fourteen 64-bit counters

The STATS_READ counters are, in order: packets sent, bytes sent, and the drop
counts for reasons 1 to 12. A read by SA returns the SA's counters, in which
reasons marked "no" above are zero. A read by tenant returns the tenant's
counters for the direction given by flag bit 0.

.. csv-table::
   :header: Code, Status, Meaning
   :widths: 8 22 70

   0x00, ``OK``, Done
   0x01, ``OWNERSHIP``, "SA outside the tenant's range, or its record names another tenant"
   0x02, ``TABLE_FULL``, "SPI insertion found no place, see `SPI table`_"
   0x03, ``DUP_SPI``, The tenant already has an inbound SA with this SPI
   0x04, ``BAD_FIELD``, "A field out of range (tenant, SA, window, SPI below 256, suite, mode, weight zero, default above 2, ``mshr_cap`` zero or above 32, SA range past 16,384)"
   0x05, ``BAD_CONFIG``, "SA_ADD on an index that holds a valid SA, or TENANT_SET whose buffer minimums and reserves exceed 1,024 pages"
   0x06, ``NO_SA``, "SA_UPDATE, SA_DELETE or STATS_READ on an invalid SA, or SA_DELETE of an inbound SA whose SPI is not in the SPI table"
   0x07, ``BAD_OPCODE``, Unknown opcode
   0x08, ``MEM_ERROR``, "The fetch or a memory access of the command had an error response"
   0x09, ``UNSUPPORTED``, A valid request that this build does not implement

A command that fails changes nothing. An SA command returns the first failure
in this order:

#. a tenant above 63 or an SA index above 16,383 (``BAD_FIELD``),
#. an SA index outside the tenant's range (``OWNERSHIP``),
#. a valid record that names another tenant, read once the command has locked
   the SA's line (``OWNERSHIP``),
#. any other field (``BAD_FIELD``),
#. for SA_ADD, an index that already holds a valid SA (``BAD_CONFIG``).

The other fields that SA_ADD checks are the SPI, the window of an inbound SA,
the mode and the suite. The ``suite_mode`` byte is refused when bits 7:5 are
not zero or when bit 4 is set with bits 1:0 not zero. SA_UPDATE keeps the
suite, mode, flags, window and SPI of the SA and ignores those bytes of the
command, so it checks none of them.

Command semantics
~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: Opcode, Effect
   :widths: 16 84

   SA_ADD, "Installs the SA with sequence number 1, window top 0, empty bitmap, zero counters and the current epoch. An inbound SA is inserted in the SPI table. Later packets see the SA."
   SA_UPDATE, "Replaces the key, salt, lifetime limits, tunnel addresses, UDP ports, TTL and DSCP. The new key is read for the suite that the SA already has. The SPI, tenant, direction, suite, mode and flags stay. Lifetime counts and the soft and hard flags are cleared, and the sequence number and window carry on. Hitless, see below."
   SA_DELETE, "Removes the SPI, marks the SA deleted, writes the record back with the valid byte clear and frees the line. Completes after the write response of that record. Hitless, see below."
   TENANT_SET, "Replaces every tenant setting. Decisions taken afterwards use the new values, and packets already queued are not revisited."
   STATS_READ, Returns counters in the completion. Reads nothing but counters.
   FLUSH, "Stops admission for the tenant, drops its queued and parked packets and frames arriving meanwhile under ``FLUSHED``, waits for its dispatched packets to commit and its fills in flight to finish, writes back and invalidates its cache lines and resumes admission. Completes after the write responses. The records stay valid."
   NOP, Completes with ``OK``

For an AES suite, SA_ADD and SA_UPDATE expand the key into round keys and
compute H to H^4 before they write the context. A ChaCha20-Poly1305 key is
written as it is, in round keys 0 and 1 (see `SA context record`_), and no key
schedule runs for it.

SA_UPDATE and SA_DELETE are hitless. The engine counts, per tenant and
direction, the packets admitted and the packets that have passed lookup, both
in admission order. A packet has passed lookup once it hits, parks on a miss or
is dropped at lookup. A packet held on its tenant's pending list has not. The
direction of the SA is known only from its context, so the command snapshots
the admitted counts of both directions of its SA's tenant and waits until both
looked-up counts reach them. Then it swaps the context (update) or removes the
SPI and marks the SA deleted (delete). Every packet looked up before the swap is
stamped with the old version and finishes with the old context. The completion
is written only after the last of those packets has committed, and SA_UPDATE
releases its old context before it completes. A packet admitted after the
command may see either version.

Events
~~~~~~

.. csv-table::
   :header: Byte, Size, Field, Meaning
   :widths: 10 8 20 62

   0, 1, ``type``, Event type
   1, 1, ``tenant``, Tenant
   2, 2, ``sa``, "SA index, zero for null SA, drop summary and events lost"
   4, 1, ``proto``, "Null SA: IP protocol or the last IPv6 next header, zero where the frame has no such field"
   5, 1, ``reason``, "Drop summary: drop reason of the first drop counted. Memory error: access code (1 context fill read, 2 lease write, 3 write-back)."
   6, 2, ``src_port``, "Null SA: source port for TCP, UDP or SCTP that is not a fragment, else zero"
   8, 2, ``dst_port``, "Null SA: destination port, likewise"
   12, 4, ``count``, Drop summary and events lost: number counted
   16, 16, ``src_addr``, "Null SA: source address, zero where the frame has no such field"
   32, 16, ``dst_addr``, "Null SA: destination address, likewise"

.. csv-table::
   :header: Type, Name, Written when
   :widths: 8 22 70

   0x01, ``NULL_SA``, "An outbound apply frame has ``sa_valid`` clear, once per frame"
   0x02, ``SOFT_LIFE``, "An SA's count reaches or passes a soft limit, once per SA, for the first count to reach its limit"
   0x03, ``HARD_LIFE``, An SA expires on a hard limit
   0x04, ``SEQ_OVERFLOW``, An outbound SA runs out of sequence numbers
   0x05, ``DROP_SUMMARY``, "A tenant's drops since its last summary reach ``EVT_COAL_COUNT``, or ``EVT_COAL_TIMER`` cycles have passed since the first of them. It counts every drop since the last summary, which can be more than ``EVT_COAL_COUNT``. A count of 0 writes one for each drop."
   0x06, ``EVENTS_LOST``, "The ring has room again after events were lost, or the slot of a failed event write is written again"
   0x07, ``MEM_ERROR``, "A context fill, lease write or write-back of an SA had an error response, see `Memory errors`_"

The engine writes an event record as soon as the event occurs and the ring has
room, and advances ``EVT_PROD`` after the write has an OKAY response. When the
ring is full, events are dropped and counted in ``EVENTS_LOST``. The first
record written once there is room is an ``EVENTS_LOST`` record that holds the
number dropped since the previous one. ``NULL_SA`` events wait in a queue of
four. When that queue is full the event is dropped and counted the same way,
because a packet never waits for its event. An event whose record write has an
error response is also counted in ``EVENTS_LOST``, and its slot is filled by
an ``EVENTS_LOST`` record, as described in `Memory errors`_.

MSI rule
~~~~~~~~

When ``CONTROL.MSI_ENABLE`` is set, the engine writes ``MSI_DATA`` (4 bytes) to
``MSI_ADDR`` after event records, once ``EVT_COAL_COUNT`` records are waiting to
be signalled or ``EVT_COAL_TIMER`` cycles have passed since the oldest of them
was written. The MSI is issued only after every record it covers has its write
response and ``EVT_PROD`` covers them. A count or timer of zero signals each
record on its own. Completions raise no MSI.

SA context record
-----------------

One 1,024-byte record per SA index. The engine writes it on fill (the lease),
on write-back and on delete. The driver clears the valid byte before first use
and never writes it afterwards.

.. csv-table::
   :header: Byte, Size, Field, Meaning
   :widths: 10 8 24 58

   0, 1, ``valid``, Nonzero for a valid SA
   1, 1, ``tenant``, Owning tenant
   2, 1, ``flags``, "Bit 0 inbound, 1 UDP encapsulation, 2 ESN, 3 deleted, 4 hard expired, 5 soft event raised, 6 expired on a lease error"
   3, 1, ``suite_mode``, As in the command
   4, 4, ``epoch``, ``CTX_EPOCH`` when written
   8, 4, ``spi``,
   12, 4, ``salt``,
   16, 2, ``window``, Window size in packets
   18, 2, ``udp_src``,
   20, 2, ``udp_dst``,
   22, 1, ``ttl``,
   23, 1, ``dscp``,
   32, 16, ``tunnel_src``,
   48, 16, ``tunnel_dst``,
   64, 32, ``key``, "The key that the lanes use: an AES-128 key in bytes 64 to 79 with bytes 80 to 95 zero, a 32-byte key in bytes 64 to 95. Written back from round key 0 and, for AES-256 and ChaCha20-Poly1305, round key 1."
   128, 240, ``round_keys``, "Fifteen 16-byte AES round keys, round 0 first. AES-128 uses the first eleven. ChaCha20-Poly1305 holds key bytes 0 to 15 in round key 0, key bytes 16 to 31 in round key 1 and zeros in the other thirteen."
   384, 64, ``h_powers``, "H, H^2, H^3 and H^4, 16 bytes each, H = E_K(0^128). Zero for ChaCha20-Poly1305."
   448, 32, ``life_limits``, "Bytes soft, bytes hard, packets soft, packets hard, 8 bytes each"
   480, 16, ``life_count``, "Bytes, then packets, 8 bytes each"
   504, 8, ``seq_lease``, Outbound: next sequence number that a fill may issue
   512, 8, ``window_top``, Inbound: highest accepted sequence number *T*
   576, 128, ``window_bitmap``, "Inbound: bit *n* mod 1,024 is sequence number *n*, bit *k* at byte *k*/8, bit *k* mod 8"
   704, 112, ``stats``, The fourteen per-SA counters in the STATS_READ order

Every other byte is reserved. Fields read while the line is cached may be
stale, because the cache is write-back. A line that has been hit since its
fill is written back when it leaves the cache, whether or not a field changed.
A line filled from an unusable record (invalid, of another epoch or of another
tenant) is never written back. A line leaves the cache only when no packet holds
it and no command has it locked, and at most one write-back per SA is in
flight.

Registers
---------

The register port is 32 bits wide and byte addressed. Writes must set all four
strobes. A write with any strobe clear is ignored and answered with SLVERR.
Reads of unmapped offsets return zero and writes to them are ignored, both with
OKAY. A 64-bit counter is read low word first, and that read captures
the high word that the next read of the high word returns.

Access: RW read and write, RO read only, W1C write one to clear.

.. csv-table::
   :header: Offset, Name, Access, Reset, Fields
   :widths: 10 20 8 16 46

   0x000, ``ID``, RO, 0x4d435801, Block identifier and version
   0x004, ``CONTROL``, RW, 0, "Bit 0 ``ENABLE`` opens both ingress ports, bit 1 ``MSI_ENABLE``"
   0x008, ``STATUS``, "RO, W1C", 0x1, "Bit 0 ``IDLE`` (RO, no frame, packet or command inside), bit 1 ``CMD_BUSY`` (RO), bit 2 ``MEM_ERROR`` (W1C, sticky), bit 3 ``READY`` (RO, on-chip tables cleared after reset)"
   "0x010, 0x014", "``CMD_BASE_LO``, ``_HI``", RW, 0, "Command ring base, bits 6:0 zero"
   0x018, ``CMD_SIZE``, RW, 0, "Bits 4:0, log2 of entries, 0 to 16"
   0x01C, ``CMD_PROD``, RW, 0, "Doorbell, bits 16:0"
   0x020, ``CMD_CONS``, RO, 0, "Commands fetched, bits 16:0"
   "0x030, 0x034", "``CPL_BASE_LO``, ``_HI``", RW, 0, "Completion ring base, bits 6:0 zero"
   0x038, ``CPL_SIZE``, RW, 0, Bits 4:0
   0x03C, ``CPL_PROD``, RO, 0, Completions written
   0x040, ``CPL_CONS``, RW, 0, Completions consumed by the driver
   "0x050, 0x054", "``EVT_BASE_LO``, ``_HI``", RW, 0, "Event ring base, bits 5:0 zero"
   0x058, ``EVT_SIZE``, RW, 0, Bits 4:0
   0x05C, ``EVT_PROD``, RO, 0, Events written
   0x060, ``EVT_CONS``, RW, 0, Events consumed by the driver
   "0x070, 0x074", "``CTX_BASE_LO``, ``_HI``", RW, 0, "Context table base, bits 9:0 zero"
   0x078, ``CTX_EPOCH``, RW, 0, Epoch written into every record
   "0x080, 0x084", "``MSI_ADDR_LO``, ``_HI``", RW, 0, "MSI address, bits 1:0 zero"
   0x088, ``MSI_DATA``, RW, 0, MSI data
   0x08C, ``EVT_COAL_COUNT``, RW, 8, "Bits 15:0, records per MSI"
   0x090, ``EVT_COAL_TIMER``, RW, "4,096", "Bits 23:0, cycles"
   0x0A0, ``INFLIGHT_OUT``, RW, "32,768", "Bits 23:0, outbound in-flight byte limit"
   0x0A4, ``INFLIGHT_IN``, RW, "32,768", "Bits 23:0, inbound in-flight byte limit"
   0x0A8, ``DRR_QUANTUM``, RW, "1,024", "Bits 15:0, bytes per unit of weight"
   0x0AC, ``COLD_TIME``, RW, "65,536", "Bits 23:0. A line is cold between 1 and 9/8 times this many cycles after its last use."
   0x0B0, ``SEQ_LEASE``, RW, "65,536", "Sequence numbers per lease, nonzero"
   0x0B4, ``SET_WAY_LIMIT``, RW, 4, "Bits 3:0, ways of one set a tenant may hold, 1 to 8"
   0x0B8, ``RESERVE_OUT``, RW, 32, "Bits 10:0, outbound reserve in pages"
   0x0BC, ``RESERVE_IN``, RW, 32, "Bits 10:0, inbound reserve in pages"
   0x100, ``EVENTS_LOST``, RO, 0, "Events dropped since reset on a full ring, on a full ``NULL_SA`` queue or by a failed event write"
   0x200, ``INGRESS_COUNT_OUT``, RO, 0, "Seven 64-bit counters at 0x200 + 8 x reason, host ingress"
   0x240, ``INGRESS_COUNT_IN``, RO, 0, "Seven 64-bit counters at 0x240 + 8 x reason, network ingress"
   0x300, ``ACCESS_COUNT``, RO, 0, "32-bit RAM access counters at 0x300 + 4 x index, see below"

The base, size and context registers may be written only while
``CONTROL.ENABLE`` is clear and no command is in progress. Every other RW
register may be written at any time and applies to decisions taken from the
next cycle.

The access counters let a test check the per-array budgets. Each counts
accesses since reset and wraps.

.. csv-table::
   :header: Index, Counts
   :widths: 10 90

   0, Cycles since reset
   1, Packet bank cell reads
   2, Packet bank cell writes
   3, Inbound window array accesses
   4, Outbound sequence array reads
   5, Outbound sequence array writes
   6, Descriptor reads
   7, Descriptor writes
   8, Lifetime counter read-modify-writes
   9, Per-SA statistics read-modify-writes
   10, Crypto context reads

Buffer admission
----------------

The buffer holds 1,024 pages of 256 bytes. Admission charges every page of a
frame to its tenant and direction as the frame arrives, and the pages are
returned when the packet is sent or dropped. Each tenant has a minimum
(``buf_min``) and a quota (``buf_quota``), set by TENANT_SET, and each
direction has a reserve (``RESERVE_OUT``, ``RESERVE_IN``). The shared pool is
1,024 pages less every minimum and both reserves.

A page for direction *d* is granted when the tenant holds fewer than
``buf_quota`` pages in both directions together and one of these holds:

* the tenant is below its minimum for direction *d*,
* the shared pool has room, or
* the reserve of direction *d* has room.

The ``buf_min_split`` bit of TENANT_SET selects how the minimum is kept. The
inbound half of a split minimum is ``buf_min`` / 2 rounded down, and the
outbound half is the rest, so an odd page goes outbound.

.. csv-table::
   :header: ``buf_min_split``, Below the minimum for direction *d* when, Pages above the minimum
   :widths: 16 44 40

   0 (shared), "The tenant holds fewer than ``buf_min`` pages in both directions together", "The tenant's pages in both directions beyond ``buf_min``"
   1 (split), "The tenant holds fewer pages in direction *d* than that direction's half", "The sum over both directions of the pages beyond each half"

A split tenant also gets a page beyond its half of direction *d* only while its
claim is below ``buf_quota``. The claim counts each direction as the larger of
its pages and its half, so the other direction's half always remains within
the quota.

A page above the minimum is counted against the pool while the pool has room,
and against the direction's reserve otherwise. Pages released above the
minimum repay the reserve of their direction first. A frame that is refused a
page is dropped at ``tlast`` under ``BUF_FULL`` and its pages are released, so
a 9,216-byte frame is lost if any one of its 36 pages is refused.

A TENANT_SET may change ``buf_min``, ``buf_min_split`` or ``buf_quota`` while
the tenant holds pages. The pages stay charged, and from the next cycle they
are counted against the pool under the new rule.

Choosing the rule
~~~~~~~~~~~~~~~~~

Leave ``buf_min_split`` clear for a tenant whose traffic runs mostly in one
direction. A backlog in that direction can use the whole minimum. Note that a
backlog in one direction can then hold the whole minimum, and the other
direction's frames get pages only from the pool or their reserve.

Set ``buf_min_split`` for a tenant that must keep its weighted share in both
directions at once. Each direction then keeps its half whatever the other
direction holds, but a backlog in one direction gets only its half before it
competes for the pool.

Scheduling
----------

Each tenant has an outbound and an inbound queue. Each direction runs its own
byte-based DRR over its 64 queues, and a two-way round robin between the
directions takes the single dispatch slot of each cycle. A direction is closed,
and its DRR state frozen, while its in-flight bytes (dispatched and not yet sent
or dropped) exceed its ``INFLIGHT`` limit or it has no eligible queue. A
queue's quantum is its weight times ``DRR_QUANTUM``. A queue is eligible when
it is not empty and its token bucket is not negative.

A queue gains its quantum at the start of its turn and is served while its
deficit is positive. Each packet subtracts its frame length when it is picked.
An outbound packet also owes the bytes that ESP adds to it, which its queue
pays at its next pick, so the deficit counts the bytes that leave. Inbound
packets are charged their frame length only, because the decapsulated length
is known only when the lane finishes. A turn ends at most one packet and its
growth in debt, and the debt carries to the next turn. A queue that
empties loses its remaining credit. While every weight times ``DRR_QUANTUM`` is
at most 8,192 bytes and every frame is at least 64 bytes, an eligible backlogged
queue is served within 16,500 cycles.

Over any 65,536-cycle window in which its queue stays backlogged, a tenant's
committed bytes stay within one quantum plus 9,216 bytes of its weighted share
of its direction.

Sizing buffer minimums
~~~~~~~~~~~~~~~~~~~~~~

The fairness bound holds only while a queue stays backlogged. Under overload
every page above the minimums goes to whichever frame arrives first, so a
tenant that must keep its weighted share needs a minimum large enough to hold,
in each direction:

* one DRR turn, *n* = ceil(*w* x ``DRR_QUANTUM`` / *L*) frames, which is its
  share of a round plus the frame that ends the turn,
* the next frame, which arrives while the turn is served,
* its weighted share of the direction's in-flight limit, *w* / *W* x
  ``INFLIGHT`` bytes.

Here *w* is the tenant's weight, *W* the sum of the weights of the direction's
backlogged queues, *L* the bytes a frame is charged by DRR (its length inbound,
its length plus the ESP growth outbound), *B* its length on the ingress port,
which is what the in-flight count holds, and *p* the pages a frame holds (an
outbound apply frame includes the extra page for its ESP output). In pages the
need of one direction is

   (*n* + 1) x *p* + ceil(*w* x ``INFLIGHT`` / *W* x *p* / *B*)

A tenant that is backlogged in one direction only keeps ``buf_min_split``
clear, and its ``buf_min`` must be at least that direction's need. A tenant
that is backlogged in both directions sets ``buf_min_split``, and each half
must hold its own direction's need, so ``buf_min`` must be at least twice the
larger need. A shared minimum of the sum of both needs is not enough, because
a backlog in one direction can hold more than its need and take the other
direction's pages. The sum of every ``buf_min`` and both reserves must fit in
1,024 pages, or TENANT_SET fails with ``BAD_CONFIG``.

The table gives the needs of the eight tenants of the fairness target with
``DRR_QUANTUM`` = 1,024, both ``INFLIGHT`` limits at 32,768 and *W* = 30. The
frames are tunnel-mode AES-256-GCM over IPv4, and their lengths are taken on
the port, without FCS, so the 1,518-byte frames of the target are 1,514 bytes
here. The ``buf_min`` column is for a split minimum.

.. csv-table::
   :header: Tenant, Weight, *B* (bytes), "Outbound *L*, *p*, *n*", Outbound need, "Inbound *L*, *p*, *n*", Inbound need, ``buf_min``
   :widths: 8 8 11 16 11 16 11 11

   1, 1, "1,514", "1,570, 7, 1", 20, "1,514, 6, 1", 17, 40
   2, 1, 590, "646, 3, 2", 15, "590, 3, 2", 15, 30
   3, 2, 590, "646, 3, 4", 27, "590, 3, 4", 27, 54
   4, 2, "9,212", "9,266, 37, 1", 83, "9,212, 36, 1", 81, 166
   5, 4, "1,514", "1,570, 7, 3", 49, "1,514, 6, 3", 42, 98
   6, 4, "9,212", "9,266, 37, 1", 92, "9,212, 36, 1", 90, 184
   7, 8, 590, "646, 3, 13", 87, "590, 3, 14", 90, 180
   8, 8, "1,514", "1,570, 7, 6", 90, "1,514, 6, 6", 77, 180

For tenant 7 inbound, for example, one turn is ceil(8,192 / 590) = 14 frames,
so the turn and the next frame hold 15 x 3 = 45 pages, and the in-flight share
of 8 / 30 x 32,768 = 8,738 bytes is ceil(8,738 x 3 / 590) = 45 pages, 90 in all.
Its inbound half of 90 pages sets its ``buf_min`` to 180. The minimums add up
to 932 pages, and with the two reserves of 32 pages the total is 996 of the
1,024 pages, which leaves a shared pool of 28 pages.

Note that the in-flight share is an average. Just after its turn a tenant can
hold its whole turn in flight, more than its share, and then the next frame
needs a page from the pool or the reserve.

Where requests meet
-------------------

These are the outcomes wherever two requests reach one address or resource. A
row that says the order is free means that either outcome is correct and the
reference model must accept both.

.. csv-table::
   :header: Requests, Outcome
   :widths: 36 64

   SA_ADD and packets on the same SA, "A packet looked up before the command locks the line sees no SA (``SA_INVALID`` outbound, ``UNKNOWN_SPI`` inbound). Which side of the lock a packet falls on is free."
   Packets that meet a line locked by a command, "They park on the command's MSHR and are looked up again at unlock. After SA_ADD they use the new SA. After SA_DELETE, an SA_ADD that failed, or a command whose fill had an error response, they are dropped under ``SA_INVALID``. During SA_UPDATE, whether they finish with the old or the new context is free, and the completion waits for every one that uses the old context."
   A command on an SA whose fill is in flight, "The command joins that MSHR. At fill, the packets parked on the miss are released first with the filled record, and only then is the line locked for the command."
   SA_ADD into a set whose ways are all pinned, The SA is installed in the overflow line of the command's MSHR and the command completes. It never waits for a way.
   "SA_ADD of an SPI already held by the tenant, or with the table full", "``DUP_SPI`` or ``TABLE_FULL``, nothing changed"
   "SA_UPDATE with old-version packets queued, parked and in lanes", Every packet admitted before the command finishes with the old context. Packets admitted after it may use either version. The completion follows the last old-version commit.
   SA_DELETE with packets of the SA on the tenant's pending list, "They were admitted first, so they are looked up before the delete takes effect and finish with the SA. A later SA_ADD of the index is never seen by them."
   SA_DELETE or SA_UPDATE while a hard expiry is raised, The order is free. The command completes either way.
   SA_UPDATE or SA_DELETE with packets of the tenant's other direction admitted, The command waits until they too have passed lookup.
   Two commands on one SA, Executed in ring order. The second starts after the first completes.
   Fill and eviction of one SA, A miss on an SA whose write-back is in flight issues its read only after the write response. It never reads the stale record.
   Miss on an SA held in an overflow line, The lookup compares the overflow lines' tags too. The packet hits that line and no second line is filled.
   Miss when the only free MSHR still has its overflow line occupied, The MSHR takes the miss only if the miss gets a way. Otherwise the packet waits as if its tenant were at its MSHR cap. The occupied line is never replaced.
   "SPI insert, cuckoo move or removal and a lookup of that SPI", "The lookup sees the old or the new mapping, and finds a moved SA in its old or its new place, never neither."
   Miss by a tenant at its occupancy cap or set limit, "Victim order: an invalid way (below cap and set limit), the tenant's own least recently used unpinned way, another tenant's cold unpinned way (below cap and set limit), else the MSHR's overflow line."
   Miss by a tenant at its MSHR cap, "The packet waits on the tenant's pending list, and so does every later packet of the tenant in either direction until the list is empty. Other tenants go on."
   "Miss into an overflow line by a tenant whose misses hold as many overflow lines as its ``mshr_cap``", "The packet waits on the tenant's pending list as if the tenant were at its MSHR cap. Its parked packets are retried only after one of those lines is freed, which happens once the packets pinning it have committed. Other tenants' misses into overflow lines go on. Lines claimed by a command's lock are not counted."
   "Miss while write-back entries or MSHRs run short (fewer than five of 64 entries free for a victim that may be dirty, or fewer than three MSHRs free)", "The packet waits on its tenant's pending list as if the tenant were at its MSHR cap, and every later packet of that tenant, hits included, joins the list until it is empty. Hits of other tenants never wait, and their misses wait only while the same resource is short."
   Doorbell write during a command fetch, "The new ``CMD_PROD`` is kept. Commands up to it are fetched after the current fetch, once each and in ring order."
   Doorbell write of the current ``CMD_PROD``, Nothing happens.
   Completion ring full, The next command waits until ``CPL_CONS`` frees an entry.
   Event ring full, Events are lost and counted. An ``EVENTS_LOST`` record comes first when there is room.
   ``EVT_CONS`` or ``CPL_CONS`` write while the engine tests for room, The order is free. The engine sees the new value at the latest one cycle later.
   Two packets of one SA committing back to back, "Committed in order. The second sees the window and the counters as updated by the first, even when its update follows in the next cycle."
   Dispatch on an SA in the cycle in which its last packet commits or becomes done, The event is taken as having happened a cycle earlier. The new packet never waits for it.
   Replay pre-check and a commit of the same inbound SA, The pre-check sees every commit answered in an earlier cycle and none later. A replay that it misses is dropped at commit under the same ``REPLAY`` reason.
   ICV failure on a packet whose later packet has passed ICV, "The later packet waits. The failed packet is dropped under ``ICV`` without touching the window, then the later packet commits."
   Outbound packet waiting for cut-through and its successor fully written, "The successor waits, because the predecessor is not done until its egress has started it or its output is fully written."
   Outbound packets of two SAs on one egress, A fully written packet goes before a cut-through start. Otherwise the order is free.
   One direction at its in-flight limit, "Its DRR pointer, current queue and deficits stay as they are. The other direction takes every dispatch slot."
   TENANT_SET while the tenant has queued packets, "Queued packets keep their place. Weight, rate and caps apply to the next decision, buffer limits and ``buf_min_split`` to the next page."
   FLUSH with packets in lanes, Those packets commit normally. Queued and parked packets are dropped under ``FLUSHED``.
   STATS_READ while packets commit, The snapshot is taken in one cycle. Whether a packet committing in that cycle is included is free.
   Register read and write in the same cycle, "The write is served first. A read also waits while a write with both its address and data is held."
   ``sof`` inside an open ingress frame, "The open frame is counted under ``MALFORMED``, the new frame starts."
   "Reset with fills, write-backs or lease writes outstanding", "All are lost. After reset the epoch rule invalidates every record, so nothing stale is used."
   A filled line before its lease write has a response, "No sequence number is issued from the line until the response. The SA's packets wait beside their queue and join it at the response, in order. Other SAs of the tenant and other queues go on."
   An outbound SA near its lease end with its renewal unanswered, "Its later arrivals wait beside the tenant's outbound queue once a packet leaves 10 or fewer acknowledged numbers, and each queued packet that meets the lease end waits there too. All join the queue in order after the response. The tenant's other SAs and every other queue go on."
   A renewal due while the lease write queue is full, "The renewal takes the next free place, ahead of every fill lease. Fill leases wait meanwhile."
   "A fill's lease write answered before its packets reach the scheduler", "They join the queue at once, as after a hit."
   "FLUSH while a fill's packets wait for its lease write", "The flush waits for the response, then drops them under ``FLUSHED`` with the rest of the queue."

Unsupported
-----------

The engine does not reassemble fragments, does not support AH,
AES-CBC with HMAC or traffic-flow confidentiality framing, and does not
generate dummy packets. An inbound dummy packet (next header 59) is delivered
in transport mode and dropped under ``PADDING`` in tunnel mode.
