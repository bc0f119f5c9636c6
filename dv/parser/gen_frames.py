#!/usr/bin/env python3
"""Build parser test frames with scapy and write them with the fields the parser must report."""
import argparse
import os
import random
import sys

from scapy.all import (IP, TCP, UDP, Dot1AD, Dot1Q, Ether, IPv6, IPv6ExtHdrDestOpt,
                       IPv6ExtHdrFragment, IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, Raw,
                       conf)
from scapy.layers.inet import IPOption, in4_chksum
from scapy.layers.inet6 import IPv6ExtHdrSegmentRouting, PadN, in6_chksum, in6_pseudoheader
from scapy.layers.ipsec import ESP, SecurityAssociation
from scapy.layers.sctp import SCTP

conf.verb = 0

BEAT_BYTES = 64
WINDOW_BYTES = 256
MAX_FRAME_BYTES = 9216
MIN_FRAME_BYTES = 60
NATT_PORT = 4500
DIR_OUT, DIR_IN = 0, 1
L3_NONE, L3_IPV4, L3_IPV6 = 0, 1, 2
OK, MAC_ERROR, MALFORMED, WINDOW, IPV4_CSUM, UDP_CSUM = 0, 1, 2, 3, 4, 5
EXT_STAGES = 5
EXT_LAYERS = {IPv6ExtHdrHopByHop: 0, IPv6ExtHdrRouting: 43, IPv6ExtHdrSegmentRouting: 43,
              IPv6ExtHdrFragment: 44, IPv6ExtHdrDestOpt: 60}
MAC = dict(dst="02:00:00:00:00:02", src="02:00:00:00:00:01")


def header_len(layer):
    return len(layer) - len(layer.payload)


def offset_of(frame, layer):
    return len(frame) - len(layer)


def ones_sum(words):
    total = sum(words)
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def route_reference(raw, l3_off):
    """Unread flag and pseudo-header adjustment of an IPv6 frame, from its bytes alone.

    The last routing header with segments left names the final destination: the last 16 bytes
    of types 0 and 2, segment list [0] of type 4. The adjustment is the ones-complement sum of
    its words and of the complemented words of the header's Destination Address. A header
    whose address is not within the first WINDOW_BYTES bytes of the frame leaves it unread.
    """
    unread, adjust, final = 0, 0, None
    kind = raw[l3_off + 6]
    start = l3_off + 40
    for _ in range(EXT_STAGES):
        if kind not in (0, 43, 44, 60):
            break
        if start + 8 > WINDOW_BYTES:
            if kind == 43:
                unread, adjust, final = 1, 0, None
            break
        length = 8 if kind == 44 else 8 * (raw[start + 1] + 1)
        if kind == 43 and raw[start + 3] != 0:
            route_type = raw[start + 2]
            at = start + 8 if route_type == 4 else start + length - 16
            if route_type in (0, 2, 4) and length >= 24 and at + 16 <= WINDOW_BYTES:
                final = raw[at:at + 16]
                header_dst = raw[l3_off + 24:l3_off + 40]
                words = [int.from_bytes(final[i:i + 2], "big") for i in range(0, 16, 2)]
                words += [0xFFFF ^ int.from_bytes(header_dst[i:i + 2], "big")
                          for i in range(0, 16, 2)]
                unread, adjust = 0, ones_sum(words)
            else:
                unread, adjust, final = 1, 0, None
        if kind == 44:
            break
        kind = raw[start]
        start += length
        if start > WINDOW_BYTES:
            break
    return unread, adjust, final


def udp_reference(raw, direction):
    """Checksum verdict on an inbound UDP datagram, taken over the IP length alone.

    Bytes past the IP length are Ethernet padding and must stay out of the sum.
    """
    frame = Ether(raw)
    if direction != DIR_IN or UDP not in frame:
        return OK
    datagram = frame[UDP]
    start = offset_of(frame, datagram)
    if IPv6 in frame:
        network = frame[IPv6]
        end = offset_of(frame, network) + 40 + network.plen
    else:
        network = frame[IP]
        end = offset_of(frame, network) + network.len
    if datagram.chksum == 0:
        return UDP_CSUM if IPv6 in frame else OK
    if IPv6 in frame:
        remainder = in6_chksum(17, datagram, raw[start:end])
    else:
        remainder = in4_chksum(17, network, raw[start:end])
    return OK if remainder == 0 else UDP_CSUM


def expected_fields(raw, direction):
    """Fields the parser reports, read from scapy's dissection of the frame."""
    frame = Ether(raw)
    fields = dict(vlan=0, l3=L3_NONE, l3_off=14, l4_off=0, esp_off=0, payload_off=0,
                  insert_off=0, nh_off=0, l4_proto=0, udp_encap=0, ike=0, esp=0, fragment=0,
                  src=0, dst=0, sport=0, dport=0, spi=0, seq=0, iv=0, dscp=0, ecn=0, ttl=0,
                  ip_end=len(raw), route_unread=0, dst_adjust=0)
    layer = frame.payload
    while isinstance(layer, (Dot1Q, Dot1AD)) and fields["vlan"] < 2:
        fields["vlan"] += 1
        layer = layer.payload
    fields["l3_off"] = 14 + 4 * fields["vlan"]
    fields["payload_off"] = fields["l3_off"]
    malformed = False
    if isinstance(layer, IP):
        # An IPv4 address takes the top 32 bits of the 128-bit address, byte 0 first
        fields.update(l3=L3_IPV4,
                      src=int.from_bytes(bytes(map(int, layer.src.split("."))) + bytes(12), "big"),
                      dst=int.from_bytes(bytes(map(int, layer.dst.split("."))) + bytes(12), "big"),
                      dscp=layer.tos >> 2, ecn=layer.tos & 3, ttl=layer.ttl,
                      ip_end=fields["l3_off"] + layer.len)
        l4_off = fields["l3_off"] + 4 * layer.ihl
        proto = layer.proto
        fragment = bool(layer.flags.MF) or layer.frag != 0
        chain_nh_off = insert_nh_off = fields["l3_off"] + 9
        insert_off = l4_off
        upper = layer.payload
    elif isinstance(layer, IPv6):
        fields.update(l3=L3_IPV6, src=int.from_bytes(bytes(layer)[8:24], "big"),
                      dst=int.from_bytes(bytes(layer)[24:40], "big"), dscp=layer.tc >> 2,
                      ecn=layer.tc & 3, ttl=layer.hlim,
                      ip_end=fields["l3_off"] + 40 + layer.plen)
        base = fields["l3_off"] + 40
        # List the chain up to the upper layer, a fragment header being the last one walked
        chain = []
        upper = layer.payload
        while type(upper) in EXT_LAYERS:
            chain.append((EXT_LAYERS[type(upper)], header_len(upper), upper.nh))
            upper = upper.payload
            if chain[-1][0] == 44:
                break
        starts = [base + sum(length for _, length, _ in chain[:index])
                  for index in range(len(chain) + 1)]
        l4_off = starts[-1]
        proto = chain[-1][2] if chain else layer.nh
        chain_nh_off = starts[-2] if chain else fields["l3_off"] + 6
        fragment = any(kind == 44 for kind, _, _ in chain)

        # ESP goes after the last hop-by-hop or routing header, and that header's next header
        # field names it
        routed = [index for index, (kind, _, _) in enumerate(chain) if kind in (0, 43)]
        if routed:
            insert_off = starts[routed[-1] + 1]
            insert_nh_off = starts[routed[-1]]
        else:
            insert_off = base
            insert_nh_off = fields["l3_off"] + 6
        malformed = len(chain) > EXT_STAGES

        # The final destination must be the one scapy puts in the pseudo-header
        fields["route_unread"], fields["dst_adjust"], final = route_reference(raw, fields["l3_off"])
        if final is not None and not fragment and isinstance(upper, (TCP, UDP)):
            expected = in6_pseudoheader(proto, upper, len(upper)).dst
            if final != bytes(IPv6(dst=expected))[24:40]:
                sys.exit("gen_frames: final destination %s, scapy has %s" % (final.hex(), expected))
    else:
        return fields, False
    inbound = direction == DIR_IN
    fields.update(l4_off=l4_off, l4_proto=proto, fragment=int(fragment),
                  insert_off=l4_off if inbound else insert_off,
                  nh_off=chain_nh_off if inbound else insert_nh_off)
    if not fragment and isinstance(upper, (TCP, UDP, SCTP)):
        fields.update(sport=upper.sport, dport=upper.dport)
    esp_layer = None
    if inbound and not fragment and isinstance(upper, UDP) and upper.dport == NATT_PORT:
        body = bytes(upper.payload)[:upper.len - 8]
        if body[:4] == b"\0\0\0\0" and len(body) >= 4 or body == b"\xff":
            fields["ike"] = 1
        else:
            esp_layer = ESP(body)
            fields["udp_encap"] = 1
            fields["esp_off"] = offset_of(frame, upper) + 8
    elif inbound and not fragment and isinstance(upper, ESP):
        esp_layer = upper
        fields["esp_off"] = offset_of(frame, upper)
    if esp_layer is not None:
        fields.update(esp=1, spi=esp_layer.spi, seq=esp_layer.seq,
                      iv=int.from_bytes(bytes(esp_layer.data)[:8], "big"),
                      payload_off=fields["esp_off"] + 16)
    return fields, malformed


def l2(rng, inner, ethertype=None, tagged=True):
    tags = rng.choice([[], [], [Dot1Q], [Dot1AD], [Dot1AD, Dot1Q], [Dot1Q, Dot1Q]]) if tagged else []
    frame = Ether(**MAC)
    for tag in tags:
        frame = frame / tag(vlan=rng.randrange(4096), prio=rng.randrange(8))
    if ethertype is not None:
        frame.getlayer(len(tags)).type = ethertype
    return frame / inner


def addresses(rng, version):
    if version == 4:
        return dict(src=f"10.{rng.randrange(256)}.{rng.randrange(256)}.{rng.randrange(1, 255)}",
                    dst=f"192.168.{rng.randrange(256)}.{rng.randrange(1, 255)}")
    return dict(src=f"2001:db8:{rng.randrange(65536):x}::{rng.randrange(1, 65536):x}",
                dst=f"fd00:{rng.randrange(65536):x}::{rng.randrange(1, 65536):x}")


def ip_header(rng, version, options=False):
    if version == 4:
        extra = {}
        if options:
            extra["options"] = [IPOption(b"\x01" * (4 * rng.randrange(1, 11)))]
        return IP(tos=rng.randrange(256), ttl=rng.randrange(1, 256), **addresses(rng, 4), **extra)
    return IPv6(tc=rng.randrange(256), hlim=rng.randrange(1, 256), fl=rng.randrange(1 << 20),
                **addresses(rng, 6))


def ext_header(rng, kind):
    """One extension header of a type number, with random options or addresses."""
    if kind == 43:
        return IPv6ExtHdrRouting(segleft=0, addresses=[addresses(rng, 6)["dst"]
                                                       for _ in range(rng.randrange(3))])
    if kind == 44:
        return IPv6ExtHdrFragment(m=rng.randrange(2), offset=rng.choice([0, 0, 5]),
                                  id=rng.randrange(1 << 32))
    layer = IPv6ExtHdrHopByHop if kind == 0 else IPv6ExtHdrDestOpt
    return layer(options=[PadN(optdata=bytes(rng.randrange(0, 30)))])


def ext_chain(rng, count):
    return [ext_header(rng, rng.choice(list(EXT_LAYERS.values()))) for _ in range(count)]


def upper_layer(rng, payload_len, kind=None):
    payload = Raw(bytes(rng.randrange(256) for _ in range(payload_len)))
    kind = kind or rng.choice(["udp", "tcp", "sctp", "other"])
    if kind == "udp":
        return UDP(sport=rng.randrange(65536), dport=rng.choice([53, 443, rng.randrange(65536)])) / payload
    if kind == "tcp":
        return TCP(sport=rng.randrange(65536), dport=rng.randrange(65536)) / payload
    if kind == "sctp":
        return SCTP(sport=rng.randrange(65536), dport=rng.randrange(65536)) / payload
    return payload


def esp_packet(rng, version, natt, payload_len):
    key = bytes(rng.randrange(256) for _ in range(rng.choice([16, 32]) + 4))
    nat = UDP(sport=rng.choice([4500, rng.randrange(1024, 65536)]), dport=NATT_PORT) if natt else None
    sa = SecurityAssociation(ESP, spi=rng.randrange(256, 1 << 32), seq_num=rng.randrange(1 << 32),
                             crypt_algo="AES-GCM", crypt_key=key, nat_t_header=nat)
    inner = ip_header(rng, version) / upper_layer(rng, payload_len)
    packet = sa.encrypt(inner)
    if natt:
        packet[UDP].chksum = None
    return packet


def finish(frame, pad):
    """Serialise, rebuilding lengths and checksums, then pad short frames."""
    raw = bytes(frame)
    if pad and len(raw) < MIN_FRAME_BYTES:
        raw += bytes(MIN_FRAME_BYTES - len(raw))
    return raw


def padded_frame(rng, version, upper, checksum):
    """A frame whose IP packet ends inside the window, followed by non-zero padding.

    The padding reaches the minimum frame size and some frames carry more trailing bytes, a
    few of them past the window. The checksum is left good, corrupted or zero.
    """
    inner = ip_header(rng, version, options=version == 4 and rng.random() < 0.3)
    if version == 6:
        for kind in rng.choice([[], [], [0], [60], [0, 60]]):
            inner = inner / ext_header(rng, kind)
    payload_len = rng.randrange(0, 20) if rng.random() < 0.6 else rng.randrange(20, 120)
    raw = bytearray(bytes(l2(rng, inner / upper_layer(rng, payload_len, upper))))
    if upper == "udp" and checksum != "good":
        position = udp_offset(bytes(raw)) + 6
        if checksum == "bad":
            raw[position + rng.randrange(2)] ^= 1 << rng.randrange(8)
            if raw[position:position + 2] == b"\0\0":
                raw[position + 1] = 1
        else:
            raw[position:position + 2] = b"\0\0"
    extra = rng.choice([0, 0, rng.randrange(1, 8), rng.randrange(1, 64)])
    if rng.random() < 0.1:
        extra = WINDOW_BYTES + rng.randrange(1, 64) - len(raw)
    length = max(len(raw) + extra, MIN_FRAME_BYTES, len(raw) + 1)
    return bytes(raw) + bytes(rng.randrange(1, 256) for _ in range(length - len(raw)))


def udp_offset(raw):
    frame = Ether(raw)
    return offset_of(frame, frame[UDP])


def make_frame(rng, kind, direction):
    """Return (raw bytes, intended reason, error on sof, error on last)."""
    version = rng.choice([4, 6])
    small = rng.random() < 0.3
    payload_len = rng.randrange(0, 12) if small else rng.randrange(0, 1400)
    reason = OK
    error_sof = error_last = 0
    if kind == "plain":
        inner = ip_header(rng, version, options=version == 4 and rng.random() < 0.3)
        if version == 6:
            chain = ext_chain(rng, rng.choice([0, 0, 1, 2, 3, 5]))
            for header in chain:
                inner = inner / header
        raw = finish(l2(rng, inner / upper_layer(rng, payload_len)), pad=True)
    elif kind in CHAINS:
        headers, upper_kind = CHAINS[kind]
        inner = ip_header(rng, 6)
        for header in headers:
            inner = inner / ext_header(rng, header)
        raw = finish(l2(rng, inner / upper_layer(rng, payload_len, upper_kind)), pad=True)
    elif kind == "route":
        raw = route_frame(rng, payload_len)
        fields, _ = expected_fields(raw, direction)
        reason = WINDOW if fields["l4_off"] + (8 if direction == DIR_IN else 4) > WINDOW_BYTES else OK
    elif kind in ("ipv4", "ipv4_more", "ipv4_offset"):
        inner = ip_header(rng, 4, options=rng.random() < 0.5)
        if kind == "ipv4_more":
            inner.flags = "MF"
        elif kind == "ipv4_offset":
            inner.flags = rng.choice(["", "MF"])
            inner.frag = rng.randrange(1, 1 << 13)
        raw = finish(l2(rng, inner / upper_layer(rng, payload_len)), pad=True)
    elif kind == "non_ip":
        raw = finish(l2(rng, Raw(bytes(rng.randrange(256) for _ in range(payload_len + 28))),
                        ethertype=0x0806), pad=True)
    elif kind == "tiny":
        inner = IP(ttl=rng.randrange(1, 256), **addresses(rng, 4)) / \
            UDP(sport=rng.randrange(65536), dport=rng.randrange(65536)) / Raw(bytes(rng.randrange(19)))
        raw = finish(l2(rng, inner, tagged=False), pad=True)
        if rng.random() < 0.3:
            raw = finish(l2(rng, Raw(bytes(rng.randrange(46, 51))), ethertype=0x88cc, tagged=False),
                         pad=True)
    elif kind == "jumbo":
        inner = ip_header(rng, version) / UDP(sport=1234, dport=rng.randrange(65536))
        overhead = len(bytes(l2(rng, inner)))
        raw = finish(l2(rng, inner / Raw(bytes(rng.randrange(256) for _ in
                                               range(MAX_FRAME_BYTES - overhead - rng.randrange(4))))),
                     pad=False)
    elif kind in ("esp", "esp_udp"):
        raw = finish(l2(rng, esp_packet(rng, version, kind == "esp_udp", payload_len)), pad=False)
    elif kind == "ike":
        body = b"\0\0\0\0" + bytes(rng.randrange(256) for _ in range(payload_len + 8))
        if rng.random() < 0.3:
            body = b"\xff"
        raw = finish(l2(rng, ip_header(rng, version) / UDP(sport=NATT_PORT, dport=NATT_PORT) /
                        Raw(body)), pad=True)
    elif kind == "bad_ipv4_csum":
        inner = ip_header(rng, 4, options=rng.random() < 0.5) / upper_layer(rng, payload_len)
        raw = bytearray(finish(l2(rng, inner), pad=True))
        l3 = offset_of(Ether(bytes(raw)), Ether(bytes(raw))[IP])
        raw[l3 + 10] ^= 1 << rng.randrange(8)
        raw = bytes(raw)
        reason = IPV4_CSUM
    elif kind in ("bad_udp_csum", "zero_udp_csum"):
        inner = ip_header(rng, version) / UDP(sport=rng.randrange(65536), dport=rng.randrange(65536)) / \
            Raw(bytes(rng.randrange(256) for _ in range(payload_len)))
        raw = bytearray(finish(l2(rng, inner), pad=False))
        position = udp_offset(bytes(raw)) + 6
        if kind == "bad_udp_csum":
            raw[position + rng.randrange(2)] ^= 1 << rng.randrange(8)
            if raw[position:position + 2] == b"\0\0":
                raw[position + 1] = 1
            bad = True
        else:
            raw[position:position + 2] = b"\0\0"
            bad = version == 6
        raw = bytes(raw)
        reason = UDP_CSUM if bad and direction == DIR_IN else OK
    elif kind == "truncated":
        raw = finish(l2(rng, ip_header(rng, version) / upper_layer(rng, payload_len + 40)), pad=False)
        l3_end = len(bytes(Ether(raw))) - len(Ether(raw).payload)
        raw = raw[:rng.randrange(max(l3_end, 15), len(raw))]
        reason = MALFORMED
    elif kind == "ihl_low":
        raw = bytearray(finish(l2(rng, ip_header(rng, 4) / upper_layer(rng, payload_len)), pad=True))
        l3 = offset_of(Ether(bytes(raw)), Ether(bytes(raw))[IP])
        raw[l3] = 0x40 | rng.randrange(5)
        raw = bytes(raw)
        reason = MALFORMED
    elif kind == "oversize":
        inner = ip_header(rng, 4) / UDP(sport=1, dport=2)
        raw = finish(l2(rng, inner / Raw(bytes(MAX_FRAME_BYTES - 20))), pad=False)
        reason = MALFORMED
    elif kind == "long_chain":
        inner = ip_header(rng, 6)
        for header in [IPv6ExtHdrDestOpt() for _ in range(EXT_STAGES + 1)]:
            inner = inner / header
        raw = finish(l2(rng, inner / UDP(sport=1, dport=2) / Raw(b"x" * payload_len)), pad=False)
        reason = MALFORMED
    elif kind == "window":
        # A large option pushes the upper layer to the window edge or past it
        pad_bytes = rng.randrange(150, 200)
        inner = ip_header(rng, 6) / IPv6ExtHdrDestOpt(options=[PadN(optdata=bytes(pad_bytes))])
        raw = finish(l2(rng, inner / UDP(sport=1, dport=2) / Raw(b"y" * (payload_len + 300))),
                     pad=False)
        fields, _ = expected_fields(raw, direction)
        reason = WINDOW if fields["l4_off"] + (8 if direction == DIR_IN else 4) > WINDOW_BYTES else OK
    elif kind.startswith("padded_"):
        # Take the verdict from the reference, then make sure it is the one intended
        upper, checksum = {"padded_udp": ("udp", "good"), "padded_bad_udp": ("udp", "bad"),
                           "padded_zero_udp": ("udp", "zero"),
                           "padded_other": (rng.choice(["tcp", "sctp", "other"]), "good")}[kind]
        raw = padded_frame(rng, version, upper, checksum)
        reason = udp_reference(raw, direction)
        bad = checksum == "bad" or checksum == "zero" and version == 6
        if reason != (UDP_CSUM if bad and direction == DIR_IN else OK):
            sys.exit("gen_frames: %s frame of IPv%d has checksum verdict %d" % (kind, version, reason))
    elif kind == "mac_error":
        raw = finish(l2(rng, ip_header(rng, version) / upper_layer(rng, payload_len)), pad=True)
        if rng.random() < 0.5:
            error_sof = 1
        else:
            error_last = 1
        reason = MAC_ERROR
    else:
        raise ValueError(kind)
    return raw, reason, error_sof, error_last


# Chains around a routing header (43), each ending in TCP
ROUTE_CHAINS = [[43], [0, 43], [60, 43, 60], [0, 60, 43]]
ROUTE_VARIANTS = ["source1", "source2", "source3", "home", "segment2", "segment3", "spent",
                  "unknown", "far"]


def routing_header(rng, variant, start):
    """Routing header of a variant, for a header that starts at a frame offset."""
    def some(count):
        return [addresses(rng, 6)["src"] for _ in range(count)]
    if variant.startswith("source"):
        count = int(variant[-1])
        return IPv6ExtHdrRouting(type=0, segleft=count, addresses=some(count))
    if variant == "home":
        return IPv6ExtHdrRouting(type=2, segleft=1, addresses=some(1))
    if variant.startswith("segment"):
        count = int(variant[-1])
        return IPv6ExtHdrSegmentRouting(segleft=count - 1, addresses=some(count))
    if variant == "spent":
        kind = rng.choice(["source", "home", "segment"])
        if kind == "segment":
            return IPv6ExtHdrSegmentRouting(segleft=0, addresses=some(rng.randrange(1, 4)))
        return IPv6ExtHdrRouting(type=0 if kind == "source" else 2, segleft=0,
                                 addresses=some(rng.randrange(1, 4) if kind == "source" else 1))
    if variant == "unknown":
        count = rng.randrange(1, 4)
        return IPv6ExtHdrRouting(type=3, segleft=rng.randrange(1, count + 1), addresses=some(count))
    # Enough addresses that the last one ends past the window
    count = max(1, (WINDOW_BYTES - 8 - start) // 16 + 1) + rng.randrange(2)
    return IPv6ExtHdrRouting(type=0, segleft=count, addresses=some(count))


def route_frame(rng, payload_len):
    chain = rng.choice(ROUTE_CHAINS)
    variant = rng.choice(ROUTE_VARIANTS)
    base = l2(rng, ip_header(rng, 6))
    start = len(base)
    headers = []
    for kind in chain:
        if kind == 43:
            headers.append(routing_header(rng, variant, start))
        elif variant == "far" and rng.randrange(2):
            # Push the routing header toward the window edge
            layer = IPv6ExtHdrHopByHop if kind == 0 else IPv6ExtHdrDestOpt
            headers.append(layer(options=[PadN(optdata=bytes(rng.randrange(100, 180)))]))
        else:
            headers.append(ext_header(rng, kind))
        start += len(headers[-1])
    inner = base
    for header in headers:
        inner = inner / header
    return finish(inner / upper_layer(rng, payload_len, "tcp"), pad=True)


# Extension chains by type number, with the upper layer after them
CHAINS = {
    "hop_dst_routing_tcp": ([0, 60, 43], "tcp"),
    "dst_routing_tcp": ([60, 43], "tcp"),
    "dst_routing_dst_tcp": ([60, 43, 60], "tcp"),
    "routing_routing_udp": ([43, 43], "udp"),
    "hop_tcp": ([0], "tcp"),
    "dst_tcp": ([60], "tcp"),
    "fragment_first": ([44], None),
    "routing_fragment": ([43, 44], None),
    "dst_fragment": ([60, 44], None),
    "hop_fragment_dst_tcp": ([0, 44, 60], "tcp"),
}

KINDS = {
    "mix": {"plain": 30, "non_ip": 4, "esp": 12, "esp_udp": 12, "ike": 5, "bad_ipv4_csum": 3,
            "bad_udp_csum": 4, "zero_udp_csum": 3, "truncated": 4, "ihl_low": 2, "long_chain": 2,
            "window": 3, "mac_error": 3, "jumbo": 1, "oversize": 1, "ipv4_more": 1,
            "ipv4_offset": 1},
    "short": {"tiny": 1},
    "jumbo": {"jumbo": 3, "plain": 4, "esp": 2, "esp_udp": 2, "oversize": 1},
    "chains": {**{name: 2 for name in CHAINS}, "ipv4": 2, "ipv4_more": 2, "ipv4_offset": 2,
               "non_ip": 1},
    "routes": {"route": 12, "plain": 2, "ipv4": 1},
    "padding": {"padded_udp": 8, "padded_bad_udp": 3, "padded_zero_udp": 2, "padded_other": 3},
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--scenario", default="mix", choices=sorted(KINDS))
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    names = list(KINDS[args.scenario])
    weights = [KINDS[args.scenario][name] for name in names]
    tally = {}
    # Write beside the target and rename, so that runs sharing a file never read it half written
    part = "%s.%d.part" % (args.out, os.getpid())
    with open(part, "w") as out:
        for number in range(args.count):
            kind = rng.choices(names, weights)[0]
            direction = rng.choice([DIR_OUT, DIR_IN])
            raw, reason, error_sof, error_last = make_frame(rng, kind, direction)
            fields, malformed = expected_fields(raw, direction)
            if malformed and reason == OK:
                reason = MALFORMED
            if len(raw) > MAX_FRAME_BYTES and reason in (OK, WINDOW, IPV4_CSUM, UDP_CSUM):
                reason = MALFORMED
            tally[kind] = tally.get(kind, 0) + 1
            beats = [raw[start:start + BEAT_BYTES] for start in range(0, len(raw), BEAT_BYTES)]
            out.write(f"F {direction} {len(raw)} {error_sof} {error_last} {rng.randrange(64)} "
                      f"{len(beats)} {number}\n")
            for beat in beats:
                out.write(f"{int.from_bytes(beat, 'little'):0128x}\n")
            f = fields
            out.write(f"E {reason} {f['vlan']} {f['l3']} {f['l3_off']} {f['l4_off']} {f['esp_off']} "
                      f"{f['payload_off']} {f['insert_off']} {f['nh_off']} {f['l4_proto']} "
                      f"{f['udp_encap']} {f['ike']} {f['esp']} {f['fragment']} {f['src']:032x} "
                      f"{f['dst']:032x} {f['sport']} {f['dport']} {f['spi']:08x} {f['seq']:08x} "
                      f"{f['iv']:016x} {f['dscp']} {f['ttl']} {f['ecn']} {f['ip_end']} "
                      f"{f['route_unread']} {f['dst_adjust']:04x}\n")
    os.replace(part, args.out)
    print(f"gen_frames: {args.count} frames of scenario {args.scenario} to {args.out}: " +
          ", ".join(f"{name} {count}" for name, count in sorted(tally.items())))
    return 0


if __name__ == "__main__":
    sys.exit(main())
