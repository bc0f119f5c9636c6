#!/usr/bin/env python3
"""Top-level traffic for one scenario and seed: tenants, SAs, input frames and the ESP results."""
import argparse
import os
import random
import socket
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM, ChaCha20Poly1305
from scapy.all import (IP, TCP, UDP, Dot1AD, Dot1Q, Ether, IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrFragment,
                       IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, IPv6ExtHdrSegmentRouting, PadN, Raw, conf)
from scapy.layers import ipsec
from scapy.layers.ipsec import ESP, SecurityAssociation

conf.verb = 0


def split_after_routing(packet, transport_proto):
    """Split an IP packet where transport-mode ESP goes: after the IPv4 header, or after the last
    IPv6 hop-by-hop or routing header, so that a destination options header ahead of it stays in
    clear (RFC 4303 section 3.1.1, RFC 8200 section 4.1)."""
    header = packet.__class__(bytes(packet))
    if header.version == 4:
        payload = header.payload
        nh = header.proto
        header.proto = transport_proto
        header.remove_payload()
        del header.chksum
        del header.len
        return header, nh, payload
    last = header
    layer = header.payload
    while isinstance(layer, (IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, IPv6ExtHdrSegmentRouting,
                             IPv6ExtHdrDestOpt)):
        if isinstance(layer, (IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, IPv6ExtHdrSegmentRouting)):
            last = layer
        layer = layer.payload
    payload = last.payload
    nh = last.nh
    last.nh = transport_proto
    last.remove_payload()
    del header.plen
    return header, nh, payload


# Scapy follows Linux and keeps every destination options header before a routing header in clear,
# as well as one with no routing header at all
ipsec.split_for_transport = split_after_routing

PORT_HOST_IN, PORT_NET_IN = 0, 1
DIR_OUT, DIR_IN = 0, 1
GCM128, GCM256, GMAC128, GMAC256, CHACHA = 0, 1, 2, 3, 4
SUITE_OPTIONS = ("aes", "chacha", "mixed")
TUNNEL4, TUNNEL6, TRANSPORT = 0, 1, 2
APPLY, BYPASS, DISCARD = 0, 1, 2
DEFAULT_BYPASS, DEFAULT_DROP, DEFAULT_EXCEPTION = 0, 1, 2
L3_NONE, L3_IPV4, L3_IPV6 = 0, 1, 2
NATT_PORT = 4500
MAX_FRAME = 9216
UPDATE_PHASE = -1
HOLD_DRAIN, HOLD_COMMANDS, HOLD_PHASE, HOLD_QUIET, HOLD_CONSUME = 1, 2, 3, 4, 5
MAC = dict(dst="02:00:00:00:00:02", src="02:00:00:00:00:01")


def address_bytes(address):
    """An IPv4 address fills bytes 0 to 3 of the 16-byte field."""
    if ":" in address:
        return socket.inet_pton(socket.AF_INET6, address)
    return socket.inet_pton(socket.AF_INET, address) + bytes(12)


class Sa:
    def __init__(self, index, tenant, direction, suite, mode, natt, esn, rng, phase=0):
        self.index = index
        self.tenant = tenant
        self.direction = direction
        self.suite = suite
        self.mode = mode
        self.natt = natt
        self.esn = esn
        self.phase = phase
        self.window = rng.choice([32, 64, 128, 1024]) if direction == DIR_IN else 0
        self.spi = rng.randrange(0x1000, 0xFFFFFFFF)
        key_bytes = 16 if suite in (GCM128, GMAC128) else 32
        self.key = rng.randbytes(key_bytes)
        self.key_fill = bytes(32 - key_bytes)
        self.salt = rng.randbytes(4)
        self.udp_src = rng.randrange(1024, 65535) if natt else 0
        self.udp_dst = NATT_PORT if natt else 0
        self.ttl = rng.randrange(16, 255)
        self.dscp = rng.randrange(0, 64)
        v6 = mode == TUNNEL6 or (mode == TRANSPORT and rng.random() < 0.5)
        self.outer_v6 = v6
        if v6:
            self.tunnel_src = "2001:db8:%x::%x" % (tenant, rng.randrange(1, 0xFFFF))
            self.tunnel_dst = "2001:db8:%x::%x" % (tenant + 0x100, rng.randrange(1, 0xFFFF))
        else:
            self.tunnel_src = "10.%d.%d.%d" % (tenant, rng.randrange(256), rng.randrange(1, 255))
            self.tunnel_dst = "10.%d.%d.%d" % (tenant + 100, rng.randrange(256), rng.randrange(1, 255))
        self.life = [0, 0, 0, 0]
        self.next_seq = 1

    def rekeyed(self, rng):
        """The record an SA_UPDATE installs: fresh key and salt, every other field kept."""
        update = Sa.__new__(Sa)
        update.__dict__.update(self.__dict__)
        update.key = rng.randbytes(len(self.key))
        update.salt = rng.randbytes(4)
        update.phase = UPDATE_PHASE
        return update

    def algorithm(self):
        if self.suite == CHACHA:
            return "CHACHA20-POLY1305"
        return "AES-NULL-GMAC" if self.suite in (GMAC128, GMAC256) else "AES-GCM"

    def aad(self, seq):
        high = (seq >> 32).to_bytes(4, "big") if self.esn else b""
        return self.spi.to_bytes(4, "big") + high + (seq & 0xFFFFFFFF).to_bytes(4, "big")

    def scapy_sa(self, inner_ecn=0):
        tunnel = None
        if self.mode == TUNNEL4:
            tunnel = IP(src=self.tunnel_src, dst=self.tunnel_dst, tos=(self.dscp << 2) | inner_ecn,
                        id=0, flags="DF", ttl=self.ttl)
        elif self.mode == TUNNEL6:
            tunnel = IPv6(src=self.tunnel_src, dst=self.tunnel_dst, tc=(self.dscp << 2) | inner_ecn,
                          fl=0, hlim=self.ttl)
        nat = UDP(sport=self.udp_src, dport=self.udp_dst) if self.natt else None
        # Every encrypt call names its sequence number. A default of zero keeps a low half of zero,
        # which scapy would otherwise replace with the SA's own starting number.
        return SecurityAssociation(ESP, spi=self.spi, seq_num=0, crypt_algo=self.algorithm(),
                                   crypt_key=self.key + self.salt, auth_algo="NULL",
                                   tunnel_header=tunnel, nat_t_header=nat, esn_en=bool(self.esn))

    def line(self):
        mode_v6 = 1 if self.outer_v6 else 0
        return ("SA %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s %s %s %s" % (
            self.phase, self.index, self.tenant, self.direction, self.suite, self.mode, self.natt,
            self.esn, self.window, self.spi, int.from_bytes(self.salt, "big"), self.udp_src,
            self.udp_dst, self.ttl, self.dscp, mode_v6, *self.life,
            (self.key_fill + self.key).hex(), self.salt.hex(), address_bytes(self.tunnel_src).hex(),
            address_bytes(self.tunnel_dst).hex()))


def fix_udp6_checksum(packet, sa=None):
    """IPv6 UDP encapsulation carries a real checksum, which scapy's NAT-T header leaves at zero.
    In transport mode scapy also leaves ESP as the next header of an extension header ahead of the
    UDP header."""
    if sa is not None and sa.natt and sa.mode == TRANSPORT and packet.haslayer(IPv6):
        layer = packet[IPv6]
        while not isinstance(layer.payload, (ESP, UDP)):
            layer = layer.payload
        layer.nh = socket.IPPROTO_UDP
        packet = packet.__class__(bytes(packet))
    if packet.haslayer(IPv6) and packet.haslayer(UDP) and packet[UDP].dport == NATT_PORT:
        packet[UDP].chksum = None
        return packet.__class__(bytes(packet))
    return packet


def esp_trailer(sa, inner):
    """Payload, padding, pad length and next header of the ESP packet that carries inner."""
    inner_bytes = bytes(inner)
    if sa.mode == TRANSPORT:
        header = (inner_bytes[0] & 0xF) * 4 if isinstance(inner, IP) else 40
        payload = inner_bytes[header:]
        next_header = inner.proto if isinstance(inner, IP) else inner.nh
    else:
        payload = inner_bytes
        next_header = 4 if isinstance(inner, IP) else 41
    pad_len = -(len(payload) + 2) % 4
    return payload + bytes(range(1, pad_len + 1)) + bytes([pad_len, next_header])


def check_sealed(sa, protected, inner, seq):
    """Seal inner again with the cryptography package and stop unless scapy's ESP packet matches."""
    esp = bytes(protected[ESP])
    iv = esp[8:16]
    sealed = ChaCha20Poly1305(sa.key).encrypt(sa.salt + iv, esp_trailer(sa, inner), sa.aad(seq))
    header = sa.spi.to_bytes(4, "big") + (seq & 0xFFFFFFFF).to_bytes(4, "big")
    if esp[:8] != header or esp[16:] != sealed:
        sys.exit("gen_traffic: scapy and ChaCha20Poly1305 disagree on SA %d sequence number %d" % (
            sa.index, seq))


def check_opened(sa, plain, inner, seq):
    """Stop unless scapy's decapsulated packet is the inner packet that the peer sealed. Transport
    mode rewrites the IPv4 checksum, which the sealed packet may carry stale."""
    opened, sealed = bytearray(bytes(plain)), bytearray(bytes(inner))
    if sa.mode == TRANSPORT and isinstance(inner, IP):
        opened[10:12] = sealed[10:12] = bytes(2)
    if opened != sealed:
        sys.exit("gen_traffic: scapy decapsulates SA %d sequence number %d into other bytes" % (
            sa.index, seq))


def l2_header(vlans):
    header = Ether(**MAC)
    for vlan in vlans:
        header = header / Dot1Q(vlan=vlan)
    return header


def inner_packet(rng, length, v6, tenant, proto=None):
    """An IP packet of exactly length bytes with a TCP or UDP payload."""
    proto = proto or rng.choice(["udp", "tcp"])
    ecn = rng.randrange(4)
    if v6:
        ip = IPv6(src="2001:db8:a:%x::%x" % (tenant, rng.randrange(1, 0xFFFF)),
                  dst="2001:db8:b:%x::%x" % (tenant, rng.randrange(1, 0xFFFF)),
                  tc=(rng.randrange(64) << 2) | ecn, hlim=64)
    else:
        ip = IP(src="192.168.%d.%d" % (tenant, rng.randrange(1, 255)),
                dst="172.16.%d.%d" % (tenant, rng.randrange(1, 255)),
                tos=(rng.randrange(64) << 2) | ecn, ttl=64, id=rng.randrange(65536))
    # scapy's ESP code dissects the packet again, so redraw ports whose dissector would not
    # rebuild the same bytes (TCP 135 as DCE/RPC)
    while True:
        l4 = UDP(sport=rng.randrange(1024, 65535), dport=rng.randrange(1, 1024)) if proto == "udp" else \
            TCP(sport=rng.randrange(1024, 65535), dport=rng.randrange(1, 1024), flags="A")
        overhead = len(ip / l4)
        payload = max(0, length - overhead)
        wire = bytes(ip / l4 / Raw(rng.randbytes(payload)))
        packet = ip.__class__(wire)
        if bytes(packet) == wire:
            return packet, ecn


class Frame:
    def __init__(self, port, tenant, data):
        self.port = port
        self.tenant = tenant
        self.data = bytes(data)
        self.sa = 0
        self.sa_valid = 0
        self.policy = APPLY
        self.error_sof = 0
        self.error_last = 0
        self.truncate_beats = 0
        self.l3 = L3_NONE
        self.fragment = 0
        self.esp = 0
        self.ike = 0
        self.malformed = 0
        self.window = 0
        self.ipv4_bad = 0
        self.udp_bad = 0
        self.spi = 0
        self.seq = 0
        self.icv_bad = 0
        self.pad_bad = 0
        self.proto = 0
        self.sport = 0
        self.dport = 0
        self.src = bytes(16)
        self.dst = bytes(16)
        self.gen_seq = 0
        self.expected = b""
        self.expected_alt = b""
        self.phase = 0
        self.hold = 0

    def describe(self):
        """Read the fields the model needs back from scapy's dissection of the frame."""
        packet = Ether(self.data)
        layer = packet.payload
        while isinstance(layer, Dot1Q):
            layer = layer.payload
        if isinstance(layer, IP):
            self.l3 = L3_IPV4
            self.src = address_bytes(layer.src)
            self.dst = address_bytes(layer.dst)
            self.fragment = int(bool(layer.flags.MF) or layer.frag != 0)
            self.proto = layer.proto
            upper = layer.payload
        elif isinstance(layer, IPv6):
            self.l3 = L3_IPV6
            self.src = address_bytes(layer.src)
            self.dst = address_bytes(layer.dst)
            self.proto = layer.nh
            upper = layer.payload
            self.fragment = int(layer.haslayer(IPv6ExtHdrFragment))
        else:
            return
        if isinstance(upper, (UDP, TCP)):
            self.sport = upper.sport
            self.dport = upper.dport
        if isinstance(upper, ESP):
            self.esp = 1
            self.spi, self.seq = upper.spi, upper.seq
        elif isinstance(upper, UDP) and upper.dport == NATT_PORT:
            body = bytes(upper.payload)
            if body[:4] == bytes(4) or body == b"\xff":
                self.ike = 1
            elif len(body) >= 8:
                self.esp = 1
                self.spi = int.from_bytes(body[0:4], "big")
                self.seq = int.from_bytes(body[4:8], "big")

    def line(self, number):
        fields = [number, self.phase, self.port, self.tenant, self.sa, self.sa_valid, self.policy,
                  self.error_sof, self.error_last, self.truncate_beats, self.l3, self.fragment,
                  self.esp, self.ike, self.malformed, self.window, self.ipv4_bad, self.udp_bad,
                  self.spi, self.seq, self.icv_bad, self.pad_bad, self.proto, self.sport,
                  self.dport, self.gen_seq, self.hold, len(self.data)]
        return ("FRAME " + " ".join(str(value) for value in fields) + " %s %s %s" % (
            self.src.hex(), self.dst.hex(), self.data.hex()))


class Scenario:
    def __init__(self, rng):
        self.rng = rng
        self.tenants = {}
        self.sas = []
        self.frames = []
        self.commands = []
        self.peer_seq = {}
        self.limits = {}
        self.seq_starts = {}
        self.rates = {}
        self.flushed = []
        self.side_files = {}
        self.suite = "aes"

    def tenant(self, number, default, sa_base, sa_count, weight=1, phase=0):
        self.tenants[(phase, number)] = (weight, default, sa_base, sa_count)

    def tenant_limits(self, number, mshr_cap, occupancy_cap, buf_min, buf_quota, loose=0, phase=0,
                      buf_min_split=0):
        """Caps and buffer pages other than the defaults (8 MSHRs, 256 ways, 96 and 600 pages).
        A loose tenant's frames are checked by SA, length and order only. With buf_min_split the
        minimum is kept as one half for each direction."""
        self.limits[(phase, number)] = (mshr_cap, occupancy_cap, buf_min, buf_quota, loose,
                                        buf_min_split)

    def add_sa(self, index, tenant, direction, suite, *args, **kwargs):
        # Replace the scenario's suites by ChaCha20-Poly1305, or every other SA's with mixed
        if self.suite == "chacha" or (self.suite == "mixed" and len(self.sas) % 2 == 0):
            suite = CHACHA
        sa = Sa(index, tenant, direction, suite, *args, rng=self.rng, **kwargs)
        self.sas.append(sa)
        return sa

    # Outbound frames
    def outbound(self, sa, length=None, v6=None, vlans=(), phase=0, update=None, inner=None):
        rng = self.rng
        length = length or rng.randrange(64, 1400)
        if v6 is None:
            v6 = rng.random() < 0.5
        if sa.mode == TRANSPORT:
            v6 = sa.outer_v6
        if inner is None:
            inner, ecn = inner_packet(rng, length, v6, sa.tenant)
        else:
            ecn = (inner.tc if isinstance(inner, IPv6) else inner.tos) & 3
        frame = Frame(PORT_HOST_IN, sa.tenant, l2_header(vlans) / inner)
        frame.sa, frame.sa_valid, frame.phase = sa.index, 1, phase
        frame.describe()
        frame.gen_seq = sa.next_seq
        sa.next_seq += 1
        self.frames.append(frame)

        # A number past the SA's last one is never sent
        if frame.gen_seq > (1 << (64 if sa.esn else 32)) - 1:
            return frame
        protected = sa.scapy_sa(ecn).encrypt(inner, seq_num=frame.gen_seq & 0xFFFFFFFF,
                                             iv=frame.gen_seq.to_bytes(8, "big"),
                                             esn=frame.gen_seq >> 32)
        if sa.suite == CHACHA:
            check_sealed(sa, protected, inner, frame.gen_seq)
        protected = fix_udp6_checksum(protected, sa)
        frame.expected = bytes(l2_header(vlans) / protected)

        # Seal the same packet under the updated key as well
        if update is not None:
            protected = update.scapy_sa(ecn).encrypt(inner, seq_num=frame.gen_seq & 0xFFFFFFFF,
                                                     iv=frame.gen_seq.to_bytes(8, "big"),
                                                     esn=frame.gen_seq >> 32)
            if update.suite == CHACHA:
                check_sealed(update, protected, inner, frame.gen_seq)
            protected = fix_udp6_checksum(protected, update)
            frame.expected_alt = bytes(l2_header(vlans) / protected)
        return frame

    def outbound_plain(self, tenant, policy, sa_index=0, sa_valid=1, length=None, expect_sa=None,
                       v6=None, proto=None, fragment=None):
        """A frame the engine leaves unprotected or drops: bypass, discard, null SA, wrong SA."""
        rng = self.rng
        v6 = rng.random() < 0.5 if v6 is None else v6
        inner, _ = inner_packet(rng, length or rng.randrange(64, 1400), v6, tenant, proto)
        if fragment == "first":
            inner.flags = "MF"
        elif fragment == "later":
            inner.frag = 64
        if fragment:
            inner.chksum = None
            inner = inner.__class__(bytes(inner))
        frame = Frame(PORT_HOST_IN, tenant, l2_header(()) / inner)
        frame.sa, frame.sa_valid, frame.policy = sa_index, sa_valid, policy
        frame.describe()
        frame.expected = frame.data
        self.frames.append(frame)
        return frame

    def non_ip(self, port, tenant, length=200, sa_index=0):
        frame = Frame(port, tenant, Ether(type=0x88B5, **MAC) / Raw(self.rng.randbytes(length - 14)))
        frame.sa, frame.sa_valid = sa_index, 1 if port == PORT_HOST_IN else 0
        frame.expected = frame.data
        self.frames.append(frame)
        return frame

    # Inbound frames, sealed by the peer with random IVs
    def peer_packet(self, sa, seq, inner, ecn, bad_pad=False):
        iv = self.rng.randbytes(8)
        good = sa.scapy_sa(ecn).encrypt(inner, seq_num=seq & 0xFFFFFFFF, iv=iv, esn=seq >> 32)
        if sa.suite == CHACHA:
            check_sealed(sa, good, inner, seq)
        good = fix_udp6_checksum(good)
        if not bad_pad:
            return good
        return self.bad_pad_packet(sa, seq, inner, iv, bytes(good))

    def bad_pad_packet(self, sa, seq, inner, iv, good):
        """The good packet's outer headers over an ESP body whose decrypted pad bytes are wrong."""
        inner_bytes = bytes(inner)
        if sa.mode == TRANSPORT:
            inner_header = (inner_bytes[0] & 0xF) * 4 if isinstance(inner, IP) else 40
            payload = inner_bytes[inner_header:]
            next_header = inner.proto if isinstance(inner, IP) else inner.nh
            header_len = inner_header + (8 if sa.natt else 0)
        else:
            payload = inner_bytes
            next_header = 4 if isinstance(inner, IP) else 41
            header_len = (40 if sa.outer_v6 else 20) + (8 if sa.natt else 0)

        # Keep 4-byte alignment with at least one pad byte, and spoil the last one
        pad_len = -(len(payload) + 2) % 4 or 4
        pad = bytearray(range(1, pad_len + 1))
        pad[-1] ^= 0x80
        trailer = payload + bytes(pad) + bytes([pad_len, next_header])

        # Seal with AESGCM, over the AAD of the specification's ESP table
        aad = sa.spi.to_bytes(4, "big") + \
            ((seq >> 32).to_bytes(4, "big") if sa.esn else b"") + \
            (seq & 0xFFFFFFFF).to_bytes(4, "big")
        cipher = ChaCha20Poly1305(sa.key) if sa.suite == CHACHA else AESGCM(sa.key)
        nonce = sa.salt + iv
        if sa.suite in (GMAC128, GMAC256):
            sealed = trailer + cipher.encrypt(nonce, b"", aad + iv + trailer)
        else:
            sealed = cipher.encrypt(nonce, trailer, aad)
        esp = sa.spi.to_bytes(4, "big") + (seq & 0xFFFFFFFF).to_bytes(4, "big") + iv + sealed

        # Refill the lengths and checksums of the outer headers
        layer = IPv6 if sa.outer_v6 else IP
        wire = bytearray(good[:header_len] + esp)
        if layer is IP:
            wire[2:4] = len(wire).to_bytes(2, "big")
        else:
            wire[4:6] = (len(wire) - 40).to_bytes(2, "big")
        if sa.natt:
            udp = header_len - 8
            wire[udp + 4:udp + 6] = (len(wire) - udp).to_bytes(2, "big")
        packet = layer(bytes(wire))
        if layer is IP:
            packet.len = None
            packet.chksum = None
        else:
            packet.plen = None
        if sa.natt:
            packet[UDP].len = None
            packet[UDP].chksum = None if sa.outer_v6 else 0
        return layer(bytes(packet))

    def inbound(self, sa, length=None, seq=None, v6=None, vlans=(), icv_bad=False, bad_pad=False,
                wrong_dst=False, phase=0, l2=None):
        rng = self.rng
        length = length or rng.randrange(64, 1400)
        if seq is None:
            seq = self.peer_seq.get(sa.index, 0) + 1
        self.peer_seq[sa.index] = max(self.peer_seq.get(sa.index, 0), seq)
        if v6 is None:
            v6 = rng.random() < 0.5
        if sa.mode == TRANSPORT:
            v6 = sa.outer_v6
        inner, ecn = inner_packet(rng, length, v6, sa.tenant)
        if sa.mode == TRANSPORT:
            if v6:
                inner[IPv6].dst = sa.tunnel_dst
            else:
                inner[IP].dst = sa.tunnel_dst
            inner = inner.__class__(bytes(inner))
        protected = self.peer_packet(sa, seq, inner, ecn, bad_pad)
        if wrong_dst:
            protected = self.redirect(protected)
        if icv_bad:
            protected = self.spoil_icv(protected)
        header = l2 if l2 is not None else l2_header(vlans)
        frame = Frame(PORT_NET_IN, sa.tenant, bytes(header / protected))
        frame.phase = phase
        frame.describe()
        frame.icv_bad = int(icv_bad)
        frame.pad_bad = int(bad_pad)
        frame.gen_seq = seq
        if not icv_bad and not bad_pad:
            plain = sa.scapy_sa(ecn).decrypt(protected, esn=seq >> 32)
            if sa.suite == CHACHA and not wrong_dst:
                check_opened(sa, plain, inner, seq)
            frame.expected = bytes(header / plain)
        self.frames.append(frame)
        return frame

    def spoil_icv(self, packet):
        """Flip one ICV bit, then recompute an IPv6 UDP checksum so only the ICV is wrong."""
        wire = bytearray(bytes(packet))
        wire[-1 - self.rng.randrange(16)] ^= 1 << self.rng.randrange(8)
        return fix_udp6_checksum(packet.__class__(bytes(wire)))

    def redirect(self, packet):
        if packet.haslayer(IP):
            packet[IP].dst = "10.250.250.250"
            packet[IP].chksum = None
        else:
            packet[IPv6].dst = "2001:db8:ffff::1"
        packet = packet.__class__(bytes(packet))
        return fix_udp6_checksum(packet)

    def replay(self, frame):
        copy = Frame(frame.port, frame.tenant, frame.data)
        copy.__dict__.update({key: value for key, value in frame.__dict__.items() if key != "data"})
        self.frames.append(copy)
        return copy

    def inbound_plain(self, tenant, ike=False, keepalive=False, length=300):
        rng = self.rng
        if ike or keepalive:
            body = b"\xff" if keepalive else bytes(4) + rng.randbytes(length)
            packet = IP(src="10.9.9.9", dst="10.%d.1.1" % tenant) / \
                UDP(sport=NATT_PORT, dport=NATT_PORT) / Raw(body)
            packet = packet.__class__(bytes(packet))
            data = bytes(Ether(**MAC) / packet)
            if len(data) < 60:
                data = None
        else:
            packet, _ = inner_packet(rng, length, rng.random() < 0.5, tenant)
            data = bytes(Ether(**MAC) / packet)
        if data is None:
            return None
        frame = Frame(PORT_NET_IN, tenant, data)
        frame.describe()
        frame.expected = frame.data
        self.frames.append(frame)
        return frame

    def malformed(self, port, tenant, kind, sa_index=0):
        rng = self.rng
        inner, _ = inner_packet(rng, rng.randrange(200, 800), False, tenant)
        data = bytearray(bytes(Ether(**MAC) / inner))
        frame = Frame(port, tenant, data)
        frame.sa, frame.sa_valid = sa_index, 1 if port == PORT_HOST_IN else 0
        if kind == "short":
            frame.data = bytes(data[:len(data) - 40])
            frame.malformed = 1
        elif kind == "ipv4_csum":
            data[24] ^= 0x5A
            frame.data = bytes(data)
            frame.ipv4_bad = 1
        elif kind == "mac_error":
            frame.error_last = 1
        elif kind == "truncated":
            frame.truncate_beats = max(1, len(data) // 64 - 1)
            frame.malformed = 1
        elif kind == "jumbo":
            inner, _ = inner_packet(rng, MAX_FRAME + 50, False, tenant)
            frame.data = bytes(Ether(**MAC) / inner)
            frame.malformed = 1
        frame.describe()
        self.frames.append(frame)
        return frame

    def write(self, path):
        with open(path, "w") as handle:
            for (phase, number), (weight, default, sa_base, sa_count) in sorted(self.tenants.items()):
                handle.write("TENANT %d %d %d %d %d %d\n" % (phase, number, weight, default, sa_base,
                                                             sa_count))
            for (phase, number), values in sorted(self.limits.items()):
                handle.write("LIMITS %d %d %d %d %d %d %d %d\n" % (phase, number, *values))
            for (phase, number), (rate, burst) in sorted(self.rates.items()):
                handle.write("RATE %d %d %d %d\n" % (phase, number, rate, burst))
            for sa in self.sas:
                handle.write(sa.line() + "\n")
            for index, start in sorted(self.seq_starts.items()):
                handle.write("SEQ %d %x\n" % (index, start))
            for command in self.commands:
                handle.write("CMD " + " ".join(str(value) for value in command) + "\n")
            for number, frame in enumerate(self.frames):
                handle.write(frame.line(number) + "\n")
                if frame.expected:
                    handle.write("EXPECT %d %s\n" % (number, frame.expected.hex()))
                if frame.expected_alt:
                    handle.write("ALTEXPECT %d %s\n" % (number, frame.expected_alt.hex()))
                if hasattr(frame, "mem_group"):
                    handle.write("MEMERR %d %d %d\n" % (number, frame.mem_group, frame.mem_drop))
            for frame in self.flushed:
                handle.write("FLUSHED %d\n" % self.frames.index(frame))
            handle.write("END\n")


# Scenarios
def smoke_outbound(scenario):
    scenario.tenant(1, DEFAULT_DROP, 16, 16)
    sa = scenario.add_sa(16, 1, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    for _ in range(6):
        scenario.outbound(sa, v6=False)


def smoke_inbound(scenario):
    scenario.tenant(1, DEFAULT_DROP, 16, 16)
    sa = scenario.add_sa(17, 1, DIR_IN, GCM256, TUNNEL4, 0, 0)
    for _ in range(6):
        scenario.inbound(sa, v6=False)


def mixed(scenario):
    rng = scenario.rng
    scenario.tenant(1, DEFAULT_EXCEPTION, 100, 20, weight=2)
    scenario.tenant(2, DEFAULT_BYPASS, 200, 20, weight=1)
    scenario.tenant(3, DEFAULT_DROP, 300, 20, weight=4)
    scenario.tenant(4, DEFAULT_EXCEPTION, 400, 20, weight=1)
    combos = [(GCM256, TUNNEL4, 0), (GCM128, TUNNEL6, 1), (GMAC256, TRANSPORT, 0),
              (GCM128, TRANSPORT, 1), (GMAC128, TUNNEL4, 1), (GCM256, TUNNEL6, 0)]
    outbound, inbound = [], []
    for number, (suite, mode, natt) in enumerate(combos):
        tenant = 1 + number % 4
        outbound.append(scenario.add_sa(tenant * 100 + number, tenant, DIR_OUT, suite, mode, natt, 0))
        inbound.append(scenario.add_sa(tenant * 100 + 10 + number, tenant, DIR_IN, suite, mode, natt,
                                       int(number == 1)))
    first_good = {}
    for step in range(160):
        pick = rng.random()
        sa = rng.choice(outbound)
        if pick < 0.55:
            scenario.outbound(sa, vlans=rng.choice([(), (7,), (7, 9)]))
        elif pick < 0.62:
            scenario.outbound_plain(sa.tenant, BYPASS)
        elif pick < 0.67:
            scenario.outbound_plain(sa.tenant, DISCARD)
        elif pick < 0.74:
            scenario.outbound_plain(rng.randrange(1, 5), APPLY, sa_valid=0)
        elif pick < 0.79:
            scenario.outbound_plain(sa.tenant, APPLY, sa_index=(sa.tenant % 4 + 1) * 100 + 1)
        elif pick < 0.83:
            scenario.non_ip(PORT_HOST_IN, sa.tenant, sa_index=sa.index)
        else:
            scenario.malformed(PORT_HOST_IN, sa.tenant,
                               rng.choice(["short", "ipv4_csum", "mac_error", "truncated"]),
                               sa_index=sa.index)
        pick = rng.random()
        sa = rng.choice(inbound)
        if pick < 0.5:
            frame = scenario.inbound(sa, vlans=rng.choice([(), (5,)]))
            first_good.setdefault(sa.index, frame)
        elif pick < 0.56:
            scenario.inbound(sa, icv_bad=True)
        elif pick < 0.61:
            scenario.inbound(sa, bad_pad=True)
        elif pick < 0.66:
            scenario.inbound(sa, wrong_dst=True)
        elif pick < 0.72 and sa.index in first_good:
            scenario.replay(first_good[sa.index])
        elif pick < 0.77:
            other = rng.choice([item for item in inbound if item.tenant != sa.tenant])
            frame = scenario.inbound(other)
            frame.tenant = sa.tenant
        elif pick < 0.84:
            scenario.inbound_plain(sa.tenant, ike=rng.random() < 0.4)
        elif pick < 0.88:
            scenario.non_ip(PORT_NET_IN, sa.tenant)
        else:
            scenario.malformed(PORT_NET_IN, sa.tenant,
                               rng.choice(["short", "ipv4_csum", "mac_error", "truncated"]))
    # Close both ports with an ordinary frame, so no truncated frame is left open
    scenario.outbound(outbound[0])
    scenario.inbound(inbound[0])

    # A command from tenant 2 naming tenant 1's SA fails and changes nothing
    scenario.commands.append(("OWNERSHIP_ADD", 0, 2, outbound[0].index, 40))
    scenario.commands.append(("OWNERSHIP_DELETE", 0, 3, inbound[0].index, 80))


def lengths(scenario):
    scenario.tenant(1, DEFAULT_DROP, 0, 64)
    sas = [scenario.add_sa(1, 1, DIR_OUT, GCM128, TUNNEL4, 0, 0),
           scenario.add_sa(2, 1, DIR_OUT, GCM256, TRANSPORT, 1, 0),
           scenario.add_sa(3, 1, DIR_OUT, GMAC256, TUNNEL6, 0, 0),
           scenario.add_sa(4, 1, DIR_IN, GCM128, TUNNEL6, 1, 0),
           scenario.add_sa(5, 1, DIR_IN, GMAC128, TRANSPORT, 0, 0),
           scenario.add_sa(6, 1, DIR_IN, GCM256, TUNNEL4, 0, 0)]
    for sa in sas:
        send = scenario.outbound if sa.direction == DIR_OUT else scenario.inbound
        for base in (64, 512, 1456):
            for extra in range(16):
                send(sa, length=base + extra, v6=False)
    for sa in sas:
        if sa.direction == DIR_OUT:
            scenario.outbound(sa, length=MAX_FRAME - 14, v6=False)
        else:
            scenario.inbound(sa, length=jumbo_inner(sa), v6=False)


def jumbo_inner(sa):
    """Longest inner packet whose inbound frame still fits in 9,216 bytes."""
    ip_header = 40 if sa.outer_v6 else 20
    fixed = 14 + (8 if sa.natt else 0) + 8 + 8 + 2 + 16
    for inner in range(MAX_FRAME, 0, -1):
        payload = inner if sa.mode != TRANSPORT else inner - 20
        header = ip_header if sa.mode != TRANSPORT else 20
        if fixed + header + payload + (-(payload + 2) % 4) <= MAX_FRAME:
            return inner
    return 0


def icv_fail_after_later(scenario):
    scenario.tenant(1, DEFAULT_DROP, 0, 16)
    sa = scenario.add_sa(3, 1, DIR_IN, GCM256, TUNNEL4, 0, 0)
    seq = 0
    # Fail a long packet, verify a short later one, then resend both numbers
    for _ in range(6):
        scenario.inbound(sa, length=8800, seq=seq + 1, icv_bad=True)
        scenario.inbound(sa, length=100, seq=seq + 2)
        scenario.inbound(sa, length=200, seq=seq + 1)
        scenario.inbound(sa, length=100, seq=seq + 2)
        seq += 2


def reset_mid_traffic(scenario):
    rng = scenario.rng
    for phase in (0, 1):
        scenario.tenant(1, DEFAULT_EXCEPTION, 10, 10, phase=phase)
        scenario.tenant(2, DEFAULT_BYPASS, 20, 10, phase=phase)
    old = [scenario.add_sa(10, 1, DIR_OUT, GCM256, TUNNEL4, 0, 0),
           scenario.add_sa(11, 1, DIR_IN, GCM128, TUNNEL6, 1, 0),
           scenario.add_sa(20, 2, DIR_OUT, GMAC128, TRANSPORT, 0, 0),
           scenario.add_sa(21, 2, DIR_IN, GCM256, TUNNEL4, 0, 0),
           scenario.add_sa(22, 2, DIR_OUT, GCM128, TUNNEL6, 0, 0)]
    for _ in range(120):
        sa = rng.choice(old[::2])
        scenario.outbound(sa)
        scenario.inbound(rng.choice([old[1], old[3]]))
    # Phase 1 re-adds every SA but 22 with fresh keys, so index 22 keeps an old-epoch record
    new = [scenario.add_sa(sa.index, sa.tenant, sa.direction, sa.suite, sa.mode, sa.natt, 0, phase=1)
           for sa in old[:4]]
    for _ in range(50):
        frame = scenario.outbound(rng.choice([new[0], new[2]]), phase=1)
        frame = scenario.inbound(rng.choice([new[1], new[3]]), phase=1)
    for frame in [scenario.outbound(old[4], phase=1), scenario.inbound(old[3], phase=1)]:
        frame.expected = b""


# Two frames for each start phase that the testbench covers
LATENCY_FRAMES = 32


def latency_1500(scenario):
    """A warm-up packet caches the SA, then every 1,500-byte frame goes to the drained engine."""
    scenario.tenant(1, DEFAULT_DROP, 0, 16)
    sa = scenario.add_sa(1, 1, DIR_OUT, GCM256, TUNNEL6, 0, 0)
    scenario.outbound(sa, length=200, v6=False)
    for _ in range(LATENCY_FRAMES):
        scenario.outbound(sa, length=1500 - 14, v6=False).hold = HOLD_DRAIN


def cut_through_9216(scenario):
    """Jumbo frames on one tunnel SA, three alone on an idle engine and then four back to back."""
    scenario.tenant(1, DEFAULT_DROP, 0, 16)
    sa = scenario.add_sa(1, 1, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    scenario.outbound(sa, length=200, v6=False)
    for _ in range(3):
        scenario.outbound(sa, length=MAX_FRAME - 14, v6=False).hold = HOLD_DRAIN
    scenario.outbound(sa, length=MAX_FRAME - 14, v6=False).hold = HOLD_DRAIN
    for _ in range(3):
        scenario.outbound(sa, length=MAX_FRAME - 14, v6=False)


def every_mode(scenario):
    """One SA each way for every mode, outer IP version and UDP encapsulation, with frames of both
    directions interleaved."""
    rng = scenario.rng
    scenario.tenant(1, DEFAULT_DROP, 0, 64)
    pairs = []
    for mode, outer_v6 in ((TUNNEL4, False), (TUNNEL6, True), (TRANSPORT, False), (TRANSPORT, True)):
        for natt in (0, 1):
            index = 2 * len(pairs)
            pair = []

            # Draw a transport SA again until its outer IP version is the one wanted
            for direction in (DIR_OUT, DIR_IN):
                sa = scenario.add_sa(index + direction, 1, direction, GCM256, mode, natt, 0)
                while sa.outer_v6 != outer_v6:
                    scenario.sas.remove(sa)
                    sa = scenario.add_sa(index + direction, 1, direction, GCM256, mode, natt, 0)
                pair.append(sa)
            pairs.append(pair)
    for _ in range(8):
        for outbound, inbound in pairs:
            scenario.outbound(outbound, vlans=rng.choice([(), (7,), (7, 9)]))
            scenario.inbound(inbound, vlans=rng.choice([(), (5,)]))


def esp_frame_inner(frame):
    """Longest inner packet whose tunnel-mode IPv4 ESP frame fits in frame bytes."""
    fixed = 14 + 20 + 8 + 8 + 16
    return (frame - fixed) // 4 * 4 - 2


def throughput(scenario, outbound_frames, inbound_frames, count, inbound_plain=False, tenants=4):
    """Four tenants (or as many as given) with one GCM-256 tunnel SA each way, a warm-up packet
    per SA, then count frames each way. Sizes are Ethernet frames with FCS, so the stream carries
    four bytes less. Inbound sizes are those of the ESP frames, or of the plaintext frames with
    inbound_plain."""
    for tenant in range(1, tenants + 1):
        scenario.tenant(tenant, DEFAULT_DROP, tenant * 16, 16)
    outbound = [scenario.add_sa(tenant * 16, tenant, DIR_OUT, GCM256, TUNNEL4, 0, 0)
                for tenant in range(1, tenants + 1)]
    inbound = [scenario.add_sa(tenant * 16 + 1, tenant, DIR_IN, GCM256, TUNNEL4, 0, 0)
               for tenant in range(1, tenants + 1)] if inbound_frames else []

    # Warm up every SA so that all contexts are cached
    for sa in outbound:
        scenario.outbound(sa, length=200, v6=False)
    for sa in inbound:
        scenario.inbound(sa, length=200, v6=False)

    # Measured frames, the first one held until the warm-up has drained
    count = int(os.environ.get("TOP_FRAMES", count))
    for index in range(count):
        size = outbound_frames[index % len(outbound_frames)] - 4
        frame = scenario.outbound(outbound[index % tenants], length=size - 14, v6=False)
        frame.hold = HOLD_DRAIN if index == 0 else 0
        if inbound:
            size = inbound_frames[index % len(inbound_frames)] - 4
            inner = size - 14 if inbound_plain else esp_frame_inner(size)
            scenario.inbound(inbound[index % tenants], length=inner, v6=False)


def imix_sizes(rng, blocks):
    """Simple IMIX: 64, 594 and 1,518-byte frames in the ratio 7:4:1, shuffled per block of 12."""
    sizes = []
    for _ in range(blocks):
        block = [64] * 7 + [594] * 4 + [1518]
        rng.shuffle(block)
        sizes += block
    return sizes


def throughput_64_out(scenario):
    throughput(scenario, [64], [], 3000)


def throughput_128(scenario):
    throughput(scenario, [128], [128], 2000)


def throughput_1500(scenario):
    throughput(scenario, [1500], [1500], 240)


def throughput_9216(scenario):
    throughput(scenario, [9216 + 4], [9216 + 4], 60)


def throughput_imix(scenario):
    rng = scenario.rng
    throughput(scenario, imix_sizes(rng, 100), imix_sizes(rng, 100), 1200, inbound_plain=True)


def fairness_weights(scenario):
    """Eight tenants with weights 1:1:2:2:4:4:8:8 and one GCM-256 tunnel SA each, a warm-up packet
    per SA, then frames offered in proportion to the weights until the offered wire bytes reach
    TOP_FAIR_BYTES. Each tenant keeps one frame size so that its egress length is fixed."""
    weights = [1, 1, 2, 2, 4, 4, 8, 8]
    sizes = [1518, 594, 594, 9216, 1518, 9216, 594, 1518]
    sas = []
    for tenant, weight in enumerate(weights, start=1):
        scenario.tenant(tenant, DEFAULT_DROP, tenant * 16, 16, weight=weight)
        sas.append(scenario.add_sa(tenant * 16, tenant, DIR_OUT, GCM256, TUNNEL4, 0, 0))

    # Warm up every SA so that all contexts are cached
    for sa in sas:
        scenario.outbound(sa, length=200, v6=False)

    # Pick the tenant furthest behind its weighted part of the offered bytes
    limit = int(os.environ.get("TOP_FAIR_BYTES", 8_000_000))
    offered = [0] * len(weights)
    first = True
    while sum(offered) < limit:
        index = min(range(len(weights)), key=lambda i: (offered[i] / weights[i], i))
        size = sizes[index] - 4
        frame = scenario.outbound(sas[index], length=size - 14, v6=False)
        frame.hold = HOLD_DRAIN if first else 0
        first = False
        offered[index] += size + 24


def rekey_three_lanes(scenario):
    rng = scenario.rng
    scenario.tenant(1, DEFAULT_DROP, 0, 16)
    outbound = scenario.add_sa(1, 1, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    inbound = scenario.add_sa(2, 1, DIR_IN, GCM128, TUNNEL6, 1, 0)
    outbound_new = outbound.rekeyed(rng)
    inbound_new = inbound.rekeyed(rng)
    scenario.sas += [outbound_new, inbound_new]

    # Fill the lanes and the queue with long packets of both SAs. Each command waits only for the
    # frames up to its own SA's last one, and the network port finishes the inbound packets long
    # before the host port has offered the outbound ones, so the inbound SA's frames come first
    # and its command follows them.
    for index in range(5):
        scenario.inbound(inbound, length=rng.randrange(2000, 4000))
    scenario.commands.append(("SA_UPDATE", 0, 1, inbound.index, len(scenario.frames) - 1))
    for index in range(10):
        scenario.outbound(outbound, length=rng.randrange(3000, 6000), v6=False, update=outbound_new)
    scenario.commands.append(("SA_UPDATE", 0, 1, outbound.index, len(scenario.frames) - 1))

    # Outbound packets admitted while the update runs may take either key
    for _ in range(6):
        scenario.outbound(outbound, update=outbound_new)

    # Both SAs after the completions, under the new keys only
    for index in range(8):
        frame = scenario.outbound(outbound, length=rng.randrange(64, 4000), update=outbound_new)
        frame.hold = HOLD_COMMANDS if index == 0 else 0
        scenario.inbound(inbound_new, length=rng.randrange(64, 4000))


def delete_inflight(scenario):
    rng = scenario.rng
    scenario.tenant(1, DEFAULT_DROP, 0, 16)
    outbound = scenario.add_sa(1, 1, DIR_OUT, GCM256, TUNNEL6, 1, 0)
    inbound = scenario.add_sa(2, 1, DIR_IN, GCM256, TUNNEL4, 0, 0)
    survivor = scenario.add_sa(3, 1, DIR_OUT, GCM128, TUNNEL4, 0, 0)

    # Fill the lanes and the queue with long packets of the SAs to delete, inbound first as above
    for index in range(5):
        scenario.inbound(inbound, length=rng.randrange(2000, 4000))
    scenario.commands.append(("SA_DELETE", 0, 1, inbound.index, len(scenario.frames) - 1))
    for index in range(10):
        scenario.outbound(outbound, length=rng.randrange(3000, 6000))
    scenario.commands.append(("SA_DELETE", 0, 1, outbound.index, len(scenario.frames) - 1))

    # Another SA of the tenant runs on through the deletes
    for _ in range(6):
        scenario.outbound(survivor)

    # Packets of the deleted SAs after the completions are dropped
    for index in range(4):
        frame = scenario.outbound(outbound, length=rng.randrange(64, 2000))
        frame.expected = b""
        frame.hold = HOLD_COMMANDS if index == 0 else 0
        scenario.inbound(inbound, length=rng.randrange(64, 2000)).expected = b""
        scenario.outbound(survivor)


def esn_wrap(scenario):
    scenario.tenant(1, DEFAULT_DROP, 0, 16)
    narrow = scenario.add_sa(1, 1, DIR_IN, GCM256, TUNNEL4, 0, 1)
    wide = scenario.add_sa(2, 1, DIR_IN, GMAC128, TUNNEL6, 1, 1)
    narrow.window = 64
    wide.window = 1024
    wrap = 1 << 32
    for sa in (narrow, wide):
        first = wrap - 4096

        # Climb to the top of the low half, leaving two holes. The climb waits for the first
        # commit, because against a window top of 0 the high half would infer as -1.
        scenario.inbound(sa, seq=first, length=200)
        for seq in range(wrap - 16, wrap):
            if seq not in (wrap - 11, wrap - 6):
                scenario.inbound(sa, seq=seq).hold = HOLD_DRAIN if seq == wrap - 16 else 0

        # Cross the wrap, then fill the holes below it and repeat numbers on both sides
        for seq in range(wrap, wrap + 4):
            scenario.inbound(sa, seq=seq)
        scenario.inbound(sa, seq=wrap - 11)
        scenario.inbound(sa, seq=wrap - 6)
        scenario.replay(scenario.frames[-3])
        scenario.inbound(sa, seq=wrap - 8)
        scenario.inbound(sa, seq=wrap + 1)

        # Behind the window, and a high half the receiver cannot infer
        scenario.inbound(sa, seq=wrap - sa.window - 40).hold = HOLD_DRAIN
        scenario.inbound(sa, seq=2 * wrap + 5)
        for seq in range(wrap + 4, wrap + 8):
            scenario.inbound(sa, seq=seq)


def cached_pairs(scenario, count=4):
    """Tenants 1 to count with one GCM-256 tunnel SA each way."""
    good = []
    for tenant in range(1, count + 1):
        scenario.tenant(tenant, DEFAULT_DROP, tenant * 128, 128)
        good.append((scenario.add_sa(tenant * 128, tenant, DIR_OUT, GCM256, TUNNEL4, 0, 0),
                     scenario.add_sa(tenant * 128 + 1, tenant, DIR_IN, GCM256, TUNNEL4, 0, 0)))
    return good


def isolation_phases(scenario, good, beside):
    """Warm up the cached SAs, then send the baseline and the same load again with beside(index,
    number, size) called after each pair of frames."""
    for outbound, inbound in good:
        scenario.outbound(outbound, length=200, v6=False)
        scenario.inbound(inbound, length=200, v6=False)
    count = int(os.environ.get("TOP_FRAMES", 240))
    size = 512 - 14
    for hold in (HOLD_DRAIN, HOLD_PHASE):
        for index in range(count):
            for number, (outbound, inbound) in enumerate(good):
                frame = scenario.outbound(outbound, length=size, v6=False)
                frame.hold = hold if index == 0 and number == 0 else 0
                scenario.inbound(inbound, length=size - 56, v6=False)
                if hold == HOLD_PHASE:
                    beside(index, number, size)


def isolation_thrash(scenario, direction=DIR_OUT):
    """Four tenants with one cached GCM-256 tunnel SA each way, then the same frames again beside a
    fifth tenant that sends one frame for each of theirs, round robin over 120 SAs 128 apart with a
    cap of four ways. An SA comes back only after far more than four of its packets were accepted,
    so every one of its packets misses even though most of them are dropped at ingress."""
    good = cached_pairs(scenario)
    thrasher = 5
    scenario.tenant(thrasher, DEFAULT_DROP, 1024, 16384 - 1024)
    scenario.tenant_limits(thrasher, mshr_cap=4, occupancy_cap=4, buf_min=8, buf_quota=24, loose=1)
    # Inbound frames are dropped at ingress more often, so more SAs keep each return far apart
    count, stride = (120, 128) if direction == DIR_OUT else (360, 32)
    misses = [scenario.add_sa(1024 + direction + stride * k, thrasher, direction, GCM256, TUNNEL4,
                              0, 0) for k in range(count)]

    def beside(index, number, size):
        sa = misses[(index * 4 + number) % len(misses)]
        if direction == DIR_OUT:
            scenario.outbound(sa, length=size, v6=False)
        else:
            scenario.inbound(sa, length=size - 56, v6=False)
    isolation_phases(scenario, good, beside)


def seq_overflow(scenario):
    """Outbound SAs started just below their last sequence number: non-ESN below 2^32, ESN across
    2^32 and ESN below 2^64. The driver rewrites the stored lease after SA_ADD and FLUSH."""
    scenario.tenant(1, DEFAULT_DROP, 0, 16)
    plain = scenario.add_sa(1, 1, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    carry = scenario.add_sa(2, 1, DIR_OUT, GCM128, TUNNEL6, 1, 1)
    last = scenario.add_sa(3, 1, DIR_OUT, GMAC256, TRANSPORT, 0, 1)
    for sa, start in ((plain, (1 << 32) - 3), (carry, (1 << 32) - 2), (last, (1 << 64) - 3)):
        scenario.seq_starts[sa.index] = start
        sa.next_seq = start
    for _ in range(6):
        for sa in (plain, carry, last):
            scenario.outbound(sa, length=scenario.rng.randrange(64, 600))


def lifetimes(scenario):
    """Soft and hard limits in packets and bytes, two SAs each way. Inbound packets past the hard
    limit follow a drain, because packets dispatched before the expiring commit are still
    delivered."""
    rng = scenario.rng
    scenario.tenant(1, DEFAULT_DROP, 0, 32)
    packets_out = scenario.add_sa(1, 1, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    bytes_out = scenario.add_sa(2, 1, DIR_OUT, GCM128, TUNNEL6, 1, 0)
    packets_in = scenario.add_sa(3, 1, DIR_IN, GCM256, TUNNEL4, 0, 0)
    bytes_in = scenario.add_sa(4, 1, DIR_IN, GMAC128, TRANSPORT, 0, 0)
    packets_out.life = [0, 0, 3, 5]
    packets_in.life = [0, 0, 2, 4]

    # Pass each outbound hard limit with the sixth packet
    sizes = []
    for _ in range(7):
        scenario.outbound(packets_out)
        sizes.append(len(scenario.outbound(bytes_out).data))
    bytes_out.life = [sizes[0] + sizes[1], sum(sizes[:5]) + 8, 0, 0]

    # Expire the inbound SAs past a forged packet, which charges nothing
    for seq in range(1, 6):
        scenario.inbound(packets_in, seq=seq, icv_bad=seq == 2)
    sizes = [len(scenario.inbound(bytes_in, seq=seq).data) for seq in range(1, 4)]
    bytes_in.life = [sizes[0], sum(sizes), 0, 0]
    for number, seq in enumerate(range(6, 9)):
        scenario.inbound(packets_in, seq=seq).hold = HOLD_DRAIN if number == 0 else 0
        scenario.inbound(bytes_in, seq=seq - 2)
        scenario.outbound(rng.choice([packets_out, bytes_out]))


def events(scenario):
    """Null-SA events under each tenant default and drop summaries, in groups that a quiet gap
    longer than the coalescing timer separates."""
    rng = scenario.rng
    scenario.tenant(1, DEFAULT_EXCEPTION, 0, 16)
    scenario.tenant(2, DEFAULT_DROP, 16, 16)
    scenario.tenant(3, DEFAULT_BYPASS, 32, 16)

    # Drop ten frames by policy, then five null-SA frames by default
    for _ in range(10):
        scenario.outbound_plain(2, DISCARD, sa_index=16, length=rng.randrange(200, 600))
    for number in range(5):
        frame = scenario.outbound_plain(2, APPLY, sa_valid=0, length=rng.randrange(200, 600))
        frame.hold = HOLD_QUIET if number == 0 else 0

    # Send null-SA frames of every shape under exception and bypass
    shapes = [(False, "udp", None), (True, "tcp", None), (False, "tcp", None), (True, "udp", None),
              (False, "udp", "first"), (False, "tcp", "later")]
    for number, (v6, proto, fragment) in enumerate(shapes):
        frame = scenario.outbound_plain(1, APPLY, sa_valid=0, length=rng.randrange(200, 600), v6=v6,
                                        proto=proto, fragment=fragment)
        frame.hold = HOLD_QUIET if number == 0 else 0
    for _ in range(2):
        scenario.outbound_plain(3, APPLY, sa_valid=0, length=rng.randrange(200, 600))

    # Leave one record alone for the timer
    scenario.outbound_plain(1, APPLY, sa_valid=0, length=300).hold = HOLD_QUIET


def event_ring_full(scenario):
    """Ten null-SA events into a ring of four, then two more once the driver has emptied it."""
    rng = scenario.rng
    scenario.tenant(1, DEFAULT_EXCEPTION, 0, 16)
    for number in range(12):
        frame = scenario.outbound_plain(1, APPLY, sa_valid=0, length=rng.randrange(200, 600))
        frame.hold = HOLD_CONSUME if number == 10 else 0


def command_status(scenario):
    """Two tenants, an SA each way, and a few packets that show the failed commands changed nothing."""
    scenario.tenant(1, DEFAULT_EXCEPTION, 0, 16)
    scenario.tenant(2, DEFAULT_DROP, 16, 16)
    inbound = scenario.add_sa(2, 1, DIR_IN, GCM256, TUNNEL4, 0, 0)
    outbound = scenario.add_sa(1, 1, DIR_OUT, GCM128, TUNNEL6, 1, 0)
    other = scenario.add_sa(17, 2, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    for _ in range(4):
        scenario.inbound(inbound)
        scenario.outbound(outbound)
        scenario.outbound(other)


def isolation_miss_storm(scenario, quota=24, stride=32):
    """Four tenants with one cached GCM-256 tunnel SA each way, alone and then beside four
    thrashers. Each thrasher has 3,840 / stride outbound SAs stride indices apart, caps of four ways
    and four MSHRs, and offers twice its share of host ingress round robin over its SAs. Between two
    packets of one SA the thrasher carries far more SAs than its ways and every overflow line can
    hold, so every packet misses and every victim is a line its own outbound traffic has written."""
    good = cached_pairs(scenario)
    storm = []
    for number, tenant in enumerate(range(5, 9)):
        base = 1024 + number * 3840
        scenario.tenant(tenant, DEFAULT_DROP, base, 3840)
        scenario.tenant_limits(tenant, mshr_cap=4, occupancy_cap=4, buf_min=8, buf_quota=quota, loose=1)
        storm.append([scenario.add_sa(base + stride * k, tenant, DIR_OUT, GCM256, TUNNEL4, 0, 0)
                      for k in range(3840 // stride)])

    # Two storm frames beside each pair, 22 bytes longer for twice the share
    turns = [0]

    def beside(index, number, size):
        for _ in range(2):
            sas = storm[turns[0] % 4]
            scenario.outbound(sas[(turns[0] // 4) % len(sas)], length=size + 22, v6=False)
            turns[0] += 1
    isolation_phases(scenario, good, beside)


def isolation_miss_storm_deep(scenario):
    """The miss storm with the default buffer quota of 600 pages for each thrasher, so that far more
    of its packets wait on misses in the shared buffer. A thrasher can then hold about 200 of its
    534-byte frames, so it gets 480 SAs 8 indices apart and uses each one once per phase. Two of its
    packets never wait on one SA together, and every packet needs a fill of its own."""
    isolation_miss_storm(scenario, quota=600, stride=8)


def isolation_thrash_in(scenario):
    """As isolation_thrash, with the fifth tenant sending inbound ESP on 120 inbound SAs."""
    isolation_thrash(scenario, DIR_IN)


def isolation_lease_stall(scenario):
    """Seven tenants with one cached GCM-256 tunnel SA each way, alone and then beside an eighth
    tenant that sends outbound at a tenth of its share, one frame for every 70 of the others, round
    robin over 120 SAs 128 apart with caps of four ways and four MSHRs. Each of its SAs is used at
    most once per phase, so every packet needs a fill and the lease write that follows it."""
    good = cached_pairs(scenario, 7)
    thrasher = 8
    scenario.tenant(thrasher, DEFAULT_DROP, 1024, 16384 - 1024)
    scenario.tenant_limits(thrasher, mshr_cap=4, occupancy_cap=4, buf_min=8, buf_quota=24, loose=1)
    misses = [scenario.add_sa(1024 + 128 * k, thrasher, DIR_OUT, GCM256, TUNNEL4, 0, 0)
              for k in range(120)]
    sent = [0]

    def beside(index, number, size):
        if (index * len(good) + number) % 70 == 0:
            scenario.outbound(misses[sent[0] % len(misses)], length=size, v6=False)
            sent[0] += 1
    isolation_phases(scenario, good, beside)


def isolation_lease_end(scenario):
    """Seven tenants with one cached GCM-256 tunnel SA each way, alone and then beside an eighth
    tenant that offers about its share on one cached outbound SA in 124-byte frames, four beside
    every seven frame pairs of the others. With a short SEQ_LEASE and slow lease writes, the SA
    issues its lease faster than the renewal is answered."""
    good = cached_pairs(scenario, 7)
    tenant = 8
    scenario.tenant(tenant, DEFAULT_DROP, 1024, 128)
    scenario.tenant_limits(tenant, mshr_cap=8, occupancy_cap=256, buf_min=8, buf_quota=600, loose=1)
    leased = scenario.add_sa(1024, tenant, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    scenario.outbound(leased, length=110, v6=False)

    def beside(index, number, size):
        if number % 2 == 0:
            scenario.outbound(leased, length=110, v6=False)
    isolation_phases(scenario, good, beside)


def isolation_overflow(scenario, rate=None):
    """Six tenants with one cached GCM-256 tunnel SA each way, alone and then beside two more. The
    thrasher (tenant 7) offers three times its share round robin over 720 outbound SAs 16 apart,
    with a cap of four ways, eight MSHRs and the default buffer quota, so that it sits at its
    occupancy cap and fills overflow lines. Its 720 frames of a phase use each SA once. Tenant 8
    has an occupancy cap of zero, so each of its misses needs an overflow line, and sends at half
    its share over 16 outbound SAs."""
    good = cached_pairs(scenario, 6)
    thrasher, second = 7, 8
    scenario.tenant(thrasher, DEFAULT_DROP, 1024, 16384 - 1024)
    scenario.tenant_limits(thrasher, mshr_cap=8, occupancy_cap=4, buf_min=8, buf_quota=600, loose=1)
    if rate:
        scenario.rates[(0, thrasher)] = (rate, 16384)
    misses = [scenario.add_sa(1024 + 16 * k, thrasher, DIR_OUT, GCM256, TUNNEL4, 0, 0)
              for k in range(720)]
    scenario.tenant(second, DEFAULT_DROP, 896, 128)
    scenario.tenant_limits(second, mshr_cap=4, occupancy_cap=0, buf_min=96, buf_quota=600)
    overflow = [scenario.add_sa(896 + k, second, DIR_OUT, GCM256, TUNNEL4, 0, 0) for k in range(16)]
    turns = [0, 0]

    def beside(index, number, size):
        if number % 2 == 0:
            scenario.outbound(misses[turns[0] % len(misses)], length=size, v6=False)
            turns[0] += 1
        if number == 0 and index % 2 == 0:
            scenario.outbound(overflow[turns[1] % len(overflow)], length=size, v6=False)
            turns[1] += 1
    isolation_phases(scenario, good, beside)


def isolation_overflow_held(scenario):
    """As isolation_overflow, with the thrasher's token buckets at a third of its share (rate 314,
    4.2 Gb/s), below the rate at which its fills complete, so that its filled packets wait in its
    queue. Each of them pins its own line, and once its four ways are pinned every new miss of the
    thrasher claims an overflow line and keeps it until the packet leaves."""
    isolation_overflow(scenario, rate=314)


def isolation_lease_queue(scenario):
    """Seven tenants with one cached GCM-256 tunnel SA each way, alone and then beside an eighth
    tenant that sends a 64-byte outbound frame beside every frame pair of the others, each on an
    SA of its own, with caps of four ways and 24 MSHRs. Every one of its packets misses, and with
    slow lease writes its fills keep the lease write queue full while the others renew theirs."""
    good = cached_pairs(scenario, 7)
    thrasher = 8
    scenario.tenant(thrasher, DEFAULT_DROP, 1024, 16384 - 1024)
    scenario.tenant_limits(thrasher, mshr_cap=24, occupancy_cap=4, buf_min=8, buf_quota=64, loose=1)
    count = int(os.environ.get("TOP_FRAMES", 240)) * len(good)
    misses = [scenario.add_sa(1024 + k, thrasher, DIR_OUT, GCM256, TUNNEL4, 0, 0)
              for k in range(count)]
    sent = [0]

    def beside(index, number, size):
        scenario.outbound(misses[sent[0] % len(misses)], length=64 - 14, v6=False)
        sent[0] += 1
    isolation_phases(scenario, good, beside)


def fairness_two_way(scenario, buf_min=None, limit=None, buf_min_split=0):
    """fairness_weights in both directions at once: each tenant also has an inbound GCM-256 tunnel
    SA, and network ingress offers the peer's frames in proportion to the weights."""
    weights = [1, 1, 2, 2, 4, 4, 8, 8]
    sizes = [1518, 594, 594, 9216, 1518, 9216, 594, 1518]
    outbound, inbound = [], []
    for tenant, weight in enumerate(weights, start=1):
        scenario.tenant(tenant, DEFAULT_DROP, tenant * 16, 16, weight=weight)
        if buf_min:
            scenario.tenant_limits(tenant, mshr_cap=8, occupancy_cap=256, buf_min=buf_min[tenant - 1],
                                   buf_quota=600, buf_min_split=buf_min_split)
        outbound.append(scenario.add_sa(tenant * 16, tenant, DIR_OUT, GCM256, TUNNEL4, 0, 0))
        inbound.append(scenario.add_sa(tenant * 16 + 1, tenant, DIR_IN, GCM256, TUNNEL4, 0, 0))

    # Warm up every SA so that all contexts are cached
    for sa in outbound:
        scenario.outbound(sa, length=200, v6=False)
    for sa in inbound:
        scenario.inbound(sa, length=200, v6=False)

    # Offer each direction in proportion to the weights, enough to outlast one window
    limit = int(os.environ.get("TOP_FAIR_BYTES", limit or 4_000_000))
    offered = {DIR_OUT: [0] * len(weights), DIR_IN: [0] * len(weights)}
    first = True
    while sum(offered[DIR_OUT]) < limit or sum(offered[DIR_IN]) < limit:
        for direction in (DIR_OUT, DIR_IN):
            share = offered[direction]
            index = min(range(len(weights)), key=lambda i: (share[i] / weights[i], i))
            size = sizes[index] - 4
            if direction == DIR_OUT:
                frame = scenario.outbound(outbound[index], length=size - 14, v6=False)
            else:
                frame = scenario.inbound(inbound[index], length=esp_frame_inner(size), v6=False)
            frame.hold = HOLD_DRAIN if first else 0
            first = False
            share[index] += len(frame.data) + 24


def fairness_two_way_held(scenario):
    """fairness_two_way with buffer minimums by frame size (280 pages for the 9,216-byte tenants,
    80 for 1,518 and 40 for 594), so that every queue can stay backlogged in both directions."""
    fairness_two_way(scenario, buf_min=[80, 40, 40, 280, 80, 280, 40, 80])


def inbound_commands_lanes(scenario):
    """SA_DELETE of one inbound SA and SA_UPDATE of another, each issued once eight long packets of
    the SA are in, so that several lanes hold its packets. Packets after each completion show the
    outcome: UNKNOWN_SPI for the deleted SA, the new key for the updated one."""
    rng = scenario.rng
    scenario.tenant(1, DEFAULT_DROP, 0, 16)
    doomed = scenario.add_sa(2, 1, DIR_IN, GCM256, TUNNEL4, 0, 0)
    rekeyed = scenario.add_sa(3, 1, DIR_IN, GCM128, TUNNEL6, 1, 1)
    rekeyed_new = rekeyed.rekeyed(rng)
    scenario.sas.append(rekeyed_new)

    for sa, kind in ((doomed, "SA_DELETE"), (rekeyed, "SA_UPDATE")):
        for index in range(8):
            frame = scenario.inbound(sa, length=rng.randrange(7000, 8800), v6=False)
            frame.hold = HOLD_COMMANDS if index == 0 and kind == "SA_UPDATE" else 0
        scenario.commands.append((kind, 0, 1, sa.index, len(scenario.frames) - 1))

    # After both completions
    for index in range(4):
        frame = scenario.inbound(doomed, length=rng.randrange(64, 2000))
        frame.expected = b""
        frame.hold = HOLD_COMMANDS if index == 0 else 0
        scenario.inbound(rekeyed_new, length=rng.randrange(64, 2000))


def flush_two_way(scenario):
    """A tenant whose token buckets allow one packet per queue, so that the rest of its frames stay
    queued in both directions until FLUSH drops them. TENANT_SET then lifts the limit, and later
    frames of both SAs pass with sequence numbers and windows carried on."""
    rng = scenario.rng
    scenario.tenant(1, DEFAULT_DROP, 0, 16)
    scenario.rates[(0, 1)] = (1, 0)
    scenario.tenant(1, DEFAULT_DROP, 0, 16, phase=UPDATE_PHASE)
    scenario.tenant(2, DEFAULT_DROP, 16, 16)
    outbound = scenario.add_sa(1, 1, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    inbound = scenario.add_sa(2, 1, DIR_IN, GCM128, TUNNEL6, 1, 0)
    other = scenario.add_sa(17, 2, DIR_OUT, GCM256, TUNNEL6, 0, 0)

    # One packet per queue leaves, the rest wait for tokens
    for index in range(6):
        frame = scenario.outbound(outbound, length=rng.randrange(200, 1400), v6=False)
        if index > 0:
            frame.expected = b""
            outbound.next_seq -= 1
            scenario.flushed.append(frame)
        frame = scenario.inbound(inbound, length=rng.randrange(200, 1400))
        if index > 0:
            frame.expected = b""
            scenario.flushed.append(frame)
        scenario.outbound(other)
    scenario.commands.append(("FLUSH", 0, 1, 0, len(scenario.frames) - 1))

    # Both directions after the flush and the new setting
    for index in range(4):
        frame = scenario.outbound(outbound, length=rng.randrange(64, 1400))
        frame.hold = HOLD_COMMANDS if index == 0 else 0
        scenario.inbound(inbound, length=rng.randrange(64, 1400))
        scenario.outbound(other)


def dest_options(length, next_header):
    """An IPv6 destination options header of length bytes padded with PadN."""
    return IPv6ExtHdrDestOpt(nh=next_header, options=[PadN(optdata=bytes(length - 4))])


def window_outbound(scenario, sa, ext_length):
    """An outbound IPv6 UDP packet whose ports end 14 + 40 + ext_length + 4 bytes into the frame."""
    rng = scenario.rng
    ip = IPv6(src="2001:db8:a:%x::%x" % (sa.tenant, rng.randrange(1, 0xFFFF)),
              dst="2001:db8:b:%x::%x" % (sa.tenant, rng.randrange(1, 0xFFFF)), hlim=64)
    inner = ip / dest_options(ext_length, 17) / UDP(sport=rng.randrange(1024, 65535), dport=53) / \
        Raw(rng.randbytes(300))
    inner = IPv6(bytes(inner))
    frame = Frame(PORT_HOST_IN, sa.tenant, l2_header(()) / inner)
    frame.sa, frame.sa_valid = sa.index, 1
    frame.describe()
    if 14 + 40 + ext_length + 4 > 256:
        frame.window = 1
    else:
        frame.gen_seq = sa.next_seq
        sa.next_seq += 1
        protected = sa.scapy_sa(0).encrypt(inner, seq_num=frame.gen_seq,
                                           iv=frame.gen_seq.to_bytes(8, "big"), esn=0)
        frame.expected = bytes(l2_header(()) / protected)
    scenario.frames.append(frame)
    return frame


def window_inbound(scenario, sa, ext_length):
    """An inbound ESP packet of an IPv6 tunnel SA with a destination options header before ESP, so
    its IV ends 14 + 40 + ext_length + 16 bytes into the frame."""
    rng = scenario.rng
    seq = scenario.peer_seq.get(sa.index, 0) + 1
    inner, ecn = inner_packet(rng, rng.randrange(200, 600), False, sa.tenant)
    protected = scenario.peer_packet(sa, seq, inner, ecn)
    wire = bytes(protected)
    header = bytearray(wire[:40])
    header[6] = 60
    header[4:6] = (len(wire) - 40 + ext_length).to_bytes(2, "big")
    data = bytes(Ether(type=0x86DD, **MAC)) + bytes(header) + bytes(dest_options(ext_length, 50)) + wire[40:]
    frame = Frame(PORT_NET_IN, sa.tenant, data)
    frame.describe()
    frame.esp, frame.spi, frame.seq, frame.gen_seq = 1, sa.spi, seq, seq
    if 14 + 40 + ext_length + 16 > 256:
        frame.window = 1
    else:
        scenario.peer_seq[sa.index] = seq
        plain = sa.scapy_sa(ecn).decrypt(protected)
        frame.expected = bytes(l2_header(()) / plain)
    scenario.frames.append(frame)
    return frame


def spoil_udp_checksum(scenario, frame, value=None):
    """Write a wrong (or the given) UDP checksum into an inbound frame."""
    packet = Ether(frame.data)
    right = packet[UDP].chksum
    packet[UDP].chksum = value if value is not None else (right ^ (1 << scenario.rng.randrange(16))) or 1
    frame.data = bytes(packet)
    frame.udp_bad = 1
    frame.expected = b""
    return frame


def parser_edges(scenario):
    """Headers at the edges of what the parser accepts: two VLAN tags in both TPID orders, IKE and
    NAT keepalives under the exception default, headers just inside and just past the 256-byte
    parse window in each direction, and UDP checksums that are wrong, zero or right."""
    rng = scenario.rng
    scenario.tenant(1, DEFAULT_EXCEPTION, 0, 32)
    tunnel4 = scenario.add_sa(1, 1, DIR_IN, GCM256, TUNNEL4, 0, 0)
    tunnel6 = scenario.add_sa(2, 1, DIR_IN, GCM128, TUNNEL6, 0, 0)
    natt6 = scenario.add_sa(3, 1, DIR_IN, GCM256, TUNNEL6, 1, 0)
    natt4 = scenario.add_sa(4, 1, DIR_IN, GMAC128, TUNNEL4, 1, 0)
    outbound = scenario.add_sa(5, 1, DIR_OUT, GCM256, TUNNEL4, 0, 0)

    # Two VLAN tags
    stacks = [Ether(**MAC) / Dot1Q(vlan=5) / Dot1Q(vlan=7),
              Ether(**MAC) / Dot1AD(vlan=11) / Dot1Q(vlan=12),
              Ether(**MAC) / Dot1Q(vlan=13) / Dot1AD(vlan=14)]
    for header in stacks:
        scenario.inbound(tunnel4, l2=header)
        scenario.inbound(natt6, l2=header)
    scenario.outbound(outbound, vlans=(21, 22))

    # IKE and NAT keepalives
    scenario.inbound_plain(1, ike=True)
    keepalive = IP(src="10.9.9.9", dst="10.1.1.1") / UDP(sport=NATT_PORT, dport=NATT_PORT) / Raw(b"\xff")
    frame = Frame(PORT_NET_IN, 1, bytes(Ether(**MAC) / IP(bytes(keepalive))) + bytes(17))
    frame.describe()
    frame.ike, frame.esp = 1, 0
    frame.expected = frame.data
    scenario.frames.append(frame)
    ike6 = IPv6(src="2001:db8:9::9", dst="2001:db8:1::1") / UDP(sport=NATT_PORT, dport=NATT_PORT) / \
        Raw(bytes(4) + rng.randbytes(120))
    frame = Frame(PORT_NET_IN, 1, bytes(Ether(**MAC) / IPv6(bytes(ike6))))
    frame.describe()
    frame.expected = frame.data
    scenario.frames.append(frame)

    # Parse window edges
    window_outbound(scenario, outbound, 192)
    window_outbound(scenario, outbound, 200)
    window_inbound(scenario, tunnel6, 184)
    window_inbound(scenario, tunnel6, 192)

    # UDP checksums on network ingress
    spoil_udp_checksum(scenario, scenario.inbound(natt6, seq=scenario.peer_seq[natt6.index] + 1))
    spoil_udp_checksum(scenario, scenario.inbound(natt6, seq=scenario.peer_seq[natt6.index] + 1), 0)
    frame = scenario.inbound(natt4, seq=1)
    spoil_udp_checksum(scenario, frame, 0x1234 if Ether(frame.data)[UDP].chksum != 0x1234 else 0x4321)
    frame = scenario.inbound(natt4, seq=1)
    packet = Ether(frame.data)
    packet[UDP].chksum = None
    frame.data = bytes(Ether(bytes(packet)))
    plain, _ = inner_packet(rng, 300, False, 1, "udp")
    frame = Frame(PORT_NET_IN, 1, bytes(Ether(**MAC) / plain))
    frame.describe()
    spoil_udp_checksum(scenario, frame)
    scenario.frames.append(frame)

    # Close with ordinary traffic
    scenario.inbound(tunnel4)
    scenario.inbound(tunnel6)
    scenario.outbound(outbound)


def buf_full_in(scenario):
    """Network ingress at one beat per cycle with host egress mostly stalled. Tenant 2 has a quota
    of eight pages, so its 1,500-byte frames meet BUF_FULL, while tenant 1 keeps its defaults and
    loses nothing."""
    scenario.tenant(1, DEFAULT_DROP, 0, 16)
    scenario.tenant(2, DEFAULT_DROP, 16, 16)
    scenario.tenant_limits(2, mshr_cap=8, occupancy_cap=256, buf_min=8, buf_quota=8, loose=1)
    steady = scenario.add_sa(1, 1, DIR_IN, GCM256, TUNNEL4, 0, 0)
    crowded = scenario.add_sa(17, 2, DIR_IN, GCM256, TUNNEL4, 0, 0)
    scenario.inbound(steady, length=200, v6=False)
    scenario.inbound(crowded, length=200, v6=False)
    for index in range(40):
        frame = scenario.inbound(crowded, length=esp_frame_inner(1500 - 4), v6=False)
        frame.hold = HOLD_DRAIN if index == 0 else 0
        if index % 4 == 0:
            scenario.inbound(steady, length=rng_length(scenario), v6=False)


def rng_length(scenario):
    return scenario.rng.randrange(64, 1400)


def reset_open_frames(scenario):
    """Three phases of one tenant, with a reset while a 9,000-byte frame is half received on network
    ingress and another while a decrypted 9,000-byte frame is half sent on host egress. Every phase
    re-adds the SAs with fresh keys."""
    rng = scenario.rng
    for phase in range(3):
        scenario.tenant(1, DEFAULT_DROP, 0, 16, phase=phase)
        outbound = scenario.add_sa(1, 1, DIR_OUT, GCM256, TUNNEL4, 0, 0, phase=phase)
        inbound = scenario.add_sa(2, 1, DIR_IN, GCM256, TUNNEL4, 0, 0, phase=phase)
        for _ in range(4 if phase else 0):
            scenario.outbound(outbound, phase=phase)
            scenario.inbound(inbound, phase=phase)
        if phase < 2:
            frame = scenario.inbound(inbound, length=9000, v6=False, phase=phase)
            frame.hold = HOLD_PHASE


SCENARIOS = {
    "smoke_outbound": smoke_outbound,
    "smoke_inbound": smoke_inbound,
    "mixed": mixed,
    "lengths": lengths,
    "icv_fail_after_later": icv_fail_after_later,
    "reset_mid_traffic": reset_mid_traffic,
    "latency_1500": latency_1500,
    "cut_through_9216": cut_through_9216,
    "modes": every_mode,
    "throughput_64_out": throughput_64_out,
    "throughput_128": throughput_128,
    "throughput_1500": throughput_1500,
    "throughput_9216": throughput_9216,
    "throughput_imix": throughput_imix,
    "fairness_weights": fairness_weights,
    "rekey_three_lanes": rekey_three_lanes,
    "delete_inflight": delete_inflight,
    "esn_wrap": esn_wrap,
    "isolation_thrash": isolation_thrash,
    "seq_overflow": seq_overflow,
    "lifetimes": lifetimes,
    "events": events,
    "event_ring_full": event_ring_full,
    "command_status": command_status,
    "isolation_miss_storm": isolation_miss_storm,
    "isolation_miss_storm_deep": isolation_miss_storm_deep,
    "isolation_thrash_in": isolation_thrash_in,
    "isolation_lease_stall": isolation_lease_stall,
    "isolation_lease_end": isolation_lease_end,
    "isolation_overflow": isolation_overflow,
    "isolation_overflow_held": isolation_overflow_held,
    "isolation_lease_queue": isolation_lease_queue,
    "fairness_two_way": fairness_two_way,
    "fairness_two_way_held": fairness_two_way_held,
    "inbound_commands_lanes": inbound_commands_lanes,
    "flush_two_way": flush_two_way,
    "parser_edges": parser_edges,
    "buf_full_in": buf_full_in,
    "reset_open_frames": reset_open_frames,
}


# Memory error scenarios
# Frames of group 0 are other tenants' traffic, sent beside the steps. The testbench sends each
# later group at once, in order, between its steps.
DROP_SA_INVALID = 6


def mem_error_background(scenario, count):
    """Tenants 1 and 2 with a good SA each way, whose frames run beside every step."""
    rng = scenario.rng
    pairs = []
    for tenant in (1, 2):
        scenario.tenant(tenant, DEFAULT_DROP, tenant * 16, 16)
        pairs.append((scenario.add_sa(tenant * 16, tenant, DIR_OUT, GCM256, TUNNEL4, 0, 0),
                      scenario.add_sa(tenant * 16 + 1, tenant, DIR_IN, GCM128, TUNNEL6, 1, 0)))
    for index in range(count):
        outbound, inbound = pairs[index % 2]
        scenario.outbound(outbound, length=rng.randrange(64, 900))
        scenario.inbound(inbound, length=rng.randrange(64, 900))


def mem_group(frame, group, drop=0):
    frame.mem_group = group
    frame.mem_drop = drop
    return frame


def mem_outbound(scenario, sa, group, dropped=False, reason=0):
    """An outbound frame of a step. A dropped one takes no sequence number. A reason makes the
    model drop the frame at lookup."""
    frame = scenario.outbound(sa, length=scenario.rng.randrange(64, 600))
    if dropped:
        sa.next_seq -= 1
        frame.expected = b""
    return mem_group(frame, group, reason)


def mem_inbound(scenario, sa, group, reason=0):
    frame = scenario.inbound(sa, length=scenario.rng.randrange(64, 600))
    if reason:
        frame.expected = b""
    return mem_group(frame, group, reason)


def mem_error_fill(scenario):
    """Tenant 3 warms an SA each way, is flushed, misses on both under a read error, then
    misses again and passes."""
    mem_error_background(scenario, 200)
    scenario.tenant(3, DEFAULT_DROP, 48, 16)
    outbound = scenario.add_sa(48, 3, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    inbound = scenario.add_sa(49, 3, DIR_IN, GCM128, TRANSPORT, 0, 0)
    for group, count, reason in ((1, 3, 0), (2, 4, DROP_SA_INVALID), (3, 4, 0)):
        for _ in range(count):
            mem_outbound(scenario, outbound, group, reason != 0, reason)
            mem_inbound(scenario, inbound, group, reason)


def mem_error_command(scenario):
    """Tenant 3 with an SA each way and one to add. Commands of every opcode meet a fetch error,
    then SA_DELETE and SA_UPDATE meet a fill error."""
    mem_error_background(scenario, 300)
    scenario.tenant(3, DEFAULT_DROP, 48, 16)
    outbound = scenario.add_sa(48, 3, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    inbound = scenario.add_sa(49, 3, DIR_IN, GCM128, TUNNEL6, 1, 0)
    added = scenario.add_sa(50, 3, DIR_OUT, GCM128, TRANSPORT, 0, 0, phase=1)
    scenario.sas += [outbound.rekeyed(scenario.rng), inbound.rekeyed(scenario.rng)]
    for group in (1, 2, 3):
        for _ in range(3):
            mem_outbound(scenario, outbound, group)
            mem_inbound(scenario, inbound, group)
            if group > 1:
                mem_outbound(scenario, added, group)


def mem_error_writes(scenario):
    """Tenant 3 holds one way. A miss evicts an SA whose write-back fails, SA_DELETE of tenant 3
    and FLUSH of tenant 4 meet write-back errors, and a completion, an event record and an MSI
    write fail. The evicting SA lies 128 indices from the evicted one, in its set if the set is
    taken from the low bits."""
    mem_error_background(scenario, 300)
    scenario.tenant(3, DEFAULT_EXCEPTION, 48, 256)
    scenario.tenant_limits(3, mshr_cap=8, occupancy_cap=1, buf_min=96, buf_quota=600)
    evicted = scenario.add_sa(48, 3, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    other = scenario.add_sa(176, 3, DIR_OUT, GCM128, TUNNEL6, 1, 0)
    deleted = scenario.add_sa(50, 3, DIR_OUT, GMAC256, TRANSPORT, 0, 0)
    for _ in range(2):
        mem_outbound(scenario, evicted, 1)
    mem_outbound(scenario, other, 2)
    for _ in range(2):
        mem_outbound(scenario, deleted, 3)
    for _ in range(2):
        mem_outbound(scenario, deleted, 4, dropped=True)
        mem_outbound(scenario, other, 4)
    for group in (5, 6, 7):
        mem_group(scenario.outbound_plain(3, APPLY, sa_valid=0, length=scenario.rng.randrange(100, 400)),
                  group)
    scenario.tenant(4, DEFAULT_DROP, 64, 16)
    flushed = scenario.add_sa(64, 4, DIR_OUT, GCM256, TUNNEL6, 0, 0)
    for _ in range(2):
        mem_outbound(scenario, flushed, 8)


def mem_error_lease(scenario):
    """Tenant 3 with two outbound SAs under a lease of eight numbers. One meets an error on a
    renewal, the other on the lease write of a fill after FLUSH."""
    mem_error_background(scenario, 300)
    scenario.tenant(3, DEFAULT_DROP, 48, 16)
    renewed = scenario.add_sa(48, 3, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    filled = scenario.add_sa(49, 3, DIR_OUT, GCM128, TUNNEL6, 1, 0)
    mem_outbound(scenario, renewed, 1)
    for _ in range(13):
        mem_outbound(scenario, renewed, 5)
    for group, count in ((2, 2), (3, 1), (4, 2)):
        for _ in range(count):
            mem_outbound(scenario, filled, group)
    mem_outbound(scenario, renewed, 4)


def mem_error_writeback(scenario):
    """Tenant 3 holds one way. Its inbound SA 49 is written back once, passes more packets and is
    then evicted by SA 177 with a failed write-back. A replay of one of those packets and new ones
    follow before and after SA_UPDATE and STATS_READ, and the SA is deleted and added again.
    Tenant 4 does the same with outbound SA 64, whose write-back fails under FLUSH."""
    mem_error_background(scenario, 200)
    scenario.tenant(3, DEFAULT_DROP, 48, 256)
    scenario.tenant_limits(3, mshr_cap=8, occupancy_cap=1, buf_min=96, buf_quota=600)
    inbound = scenario.add_sa(49, 3, DIR_IN, GCM128, TUNNEL6, 1, 0)
    evicting = scenario.add_sa(177, 3, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    scenario.sas.append(inbound.rekeyed(scenario.rng))
    inbound_again = scenario.add_sa(49, 3, DIR_IN, GCM256, TRANSPORT, 0, 0, phase=1)
    for _ in range(4):
        mem_inbound(scenario, inbound, 1)
    accepted = [mem_inbound(scenario, inbound, 2) for _ in range(4)]
    for _ in range(2):
        mem_outbound(scenario, evicting, 3)
    mem_group(scenario.replay(accepted[1]), 4)
    mem_inbound(scenario, inbound, 4)
    for _ in range(2):
        mem_inbound(scenario, inbound, 5)
    for _ in range(3):
        mem_inbound(scenario, inbound_again, 6)

    scenario.tenant(4, DEFAULT_DROP, 64, 16)
    outbound = scenario.add_sa(64, 4, DIR_OUT, GCM256, TUNNEL6, 0, 0)
    scenario.sas.append(outbound.rekeyed(scenario.rng))
    outbound_again = scenario.add_sa(64, 4, DIR_OUT, GCM128, TUNNEL4, 1, 0, phase=1)
    for group in (7, 8):
        for _ in range(3):
            mem_outbound(scenario, outbound, group)
    for group in (9, 10):
        for _ in range(2):
            mem_outbound(scenario, outbound, group, dropped=True)
    for _ in range(3):
        mem_outbound(scenario, outbound_again, 11)


def mem_error_delete_wb(scenario):
    """Tenant 3 writes an outbound and an inbound SA back once, then deletes both while their
    write-backs fail. Packets of both follow, SA_ADD meets the valid record left in memory, more
    packets follow, and both are added again once the driver clears their valid bytes."""
    mem_error_background(scenario, 200)
    scenario.tenant(3, DEFAULT_DROP, 48, 16)
    outbound = scenario.add_sa(50, 3, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    inbound = scenario.add_sa(51, 3, DIR_IN, GCM128, TUNNEL6, 1, 0)
    outbound_again = scenario.add_sa(50, 3, DIR_OUT, GCM128, TRANSPORT, 0, 0, phase=1)
    inbound_again = scenario.add_sa(51, 3, DIR_IN, GCM256, TUNNEL4, 0, 0, phase=1)
    for group in (1, 2):
        for _ in range(2):
            mem_outbound(scenario, outbound, group)
            mem_inbound(scenario, inbound, group)
    for _ in range(3):
        mem_outbound(scenario, outbound, 3, dropped=True)
    for _ in range(2):
        mem_inbound(scenario, inbound, 3)
    for _ in range(2):
        mem_outbound(scenario, outbound, 4, dropped=True)
    for _ in range(3):
        mem_outbound(scenario, outbound_again, 5)
        mem_inbound(scenario, inbound_again, 5)


def mem_error_lease_evict(scenario):
    """Tenant 3 with one outbound SA under a lease of eight numbers. Its renewal fails, then
    SA_UPDATE, FLUSH and a fill, SA_UPDATE again, and a delete and add."""
    mem_error_background(scenario, 200)
    scenario.tenant(3, DEFAULT_DROP, 48, 16)
    expired = scenario.add_sa(48, 3, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    scenario.sas.append(expired.rekeyed(scenario.rng))
    again = scenario.add_sa(48, 3, DIR_OUT, GCM128, TUNNEL6, 1, 0, phase=1)
    mem_outbound(scenario, expired, 1)
    for _ in range(13):
        mem_outbound(scenario, expired, 2)
    for group in (3, 4, 5):
        for _ in range(2):
            mem_outbound(scenario, expired, group)
    for _ in range(3):
        mem_outbound(scenario, again, 6)


def mem_error_events(scenario):
    """Tenant 3 with an outbound SA whose fills fail, null-SA frames of tenants 3 and 4 and policy
    drops of tenants 5 and 6, in groups sent while chosen event record writes are refused."""
    rng = scenario.rng
    mem_error_background(scenario, 300)
    scenario.tenant(3, DEFAULT_EXCEPTION, 48, 16)
    scenario.tenant(4, DEFAULT_BYPASS, 64, 16)
    scenario.tenant(5, DEFAULT_DROP, 80, 16)
    scenario.tenant(6, DEFAULT_DROP, 96, 16)
    filled = scenario.add_sa(48, 3, DIR_OUT, GCM256, TUNNEL4, 0, 0)

    def null_sa(tenant, group):
        mem_group(scenario.outbound_plain(tenant, APPLY, sa_valid=0, length=rng.randrange(300, 500)),
                  group)

    def discard(tenant, group):
        mem_group(scenario.outbound_plain(tenant, DISCARD, sa_index=tenant * 16,
                                          length=rng.randrange(300, 500)), group)

    # Mix the events of several tenants, behind packets that wait on a failing fill if asked
    def burst(group, fills=2):
        for _ in range(fills):
            mem_outbound(scenario, filled, group, dropped=True, reason=DROP_SA_INVALID)
        senders = [(null_sa, 3)] * 3 + [(null_sa, 4)] * 3 + [(discard, 5)] * 4 + [(discard, 6)] * 4
        rng.shuffle(senders)
        for sender, tenant in senders:
            sender(tenant, group)

    for _ in range(2):
        mem_outbound(scenario, filled, 1)
    burst(2)
    for tenant in (3, 3, 4, 4):
        null_sa(tenant, 3)
    for _ in range(4):
        discard(5, 3)
    null_sa(4, 4)
    burst(5)
    for _ in range(24):
        null_sa(4, 6)
    for _ in range(3):
        mem_outbound(scenario, filled, 7)
    for _ in range(2):
        null_sa(4, 8)
    for _ in range(3):
        null_sa(4, 9)
    burst(10, fills=0)
    null_sa(3, 11)


SCENARIOS.update(mem_error_fill=mem_error_fill, mem_error_command=mem_error_command,
                 mem_error_writes=mem_error_writes, mem_error_lease=mem_error_lease,
                 mem_error_writeback=mem_error_writeback, mem_error_delete_wb=mem_error_delete_wb,
                 mem_error_lease_evict=mem_error_lease_evict, mem_error_events=mem_error_events)


PAGE_BYTES = 256
BUFFER_PAGES = 1024
RESERVE_PAGES = 32
FAIR_WINDOW_CYCLES = 65536
FAIR_LEAD_CYCLES = 16384
FINGERPRINT_COUNTER = 5


# One SA each way carries the whole load, so every packet meets the per-SA order and numbering
def aes128_key(scenario):
    """AES-128 SAs whose command key field holds filler in bytes 0 to 15 and the key in bytes 16
    to 31: GCM and GMAC outbound, GCM inbound, each rekeyed by SA_UPDATE with other filler."""
    rng = scenario.rng
    scenario.tenant(1, DEFAULT_EXCEPTION, 0, 16)
    gcm = scenario.add_sa(1, 1, DIR_OUT, GCM128, TUNNEL4, 0, 0)
    gmac = scenario.add_sa(2, 1, DIR_OUT, GMAC128, TUNNEL6, 0, 0)
    inbound = scenario.add_sa(3, 1, DIR_IN, GCM128, TUNNEL4, 0, 0)
    sas = (gcm, gmac, inbound)
    for sa in sas:
        sa.key_fill = bytes(range(0xA0, 0xB0))
    updates = [sa.rekeyed(rng) for sa in sas]
    for update in updates:
        update.key_fill = rng.randbytes(16)
    scenario.sas += updates

    # Traffic under the first keys, then under the updated ones
    for _ in range(3):
        scenario.outbound(gcm, length=200, v6=False)
        scenario.outbound(gmac)
        scenario.inbound(inbound)
    for sa in sas:
        scenario.commands.append(("SA_UPDATE", 0, 1, sa.index, len(scenario.frames) - 1))
    for number in range(3):
        frame = scenario.outbound(gcm, length=200, v6=False, update=updates[0])
        frame.hold = HOLD_COMMANDS if number == 0 else 0
        scenario.outbound(gmac, update=updates[1])
        scenario.inbound(updates[2])


def outbound_fragment(scenario, sa, kind):
    """An outbound fragment: IPv4 with MF set (first) or a nonzero offset (later), or IPv6 with a
    fragment header (v6). A tunnel SA protects it and a transport SA leaves it to the tenant default."""
    rng = scenario.rng
    inner, _ = inner_packet(rng, rng.randrange(200, 900), kind == "v6", sa.tenant)
    if kind == "v6":
        header = inner.copy()
        header.remove_payload()
        fragment = IPv6ExtHdrFragment(nh=inner.nh, m=1, id=rng.randrange(1 << 32))
        header.nh = 44
        del header.plen
        inner = IPv6(bytes(header / fragment / inner.payload))
    else:
        if kind == "first":
            inner.flags = "MF"
        else:
            inner.frag = 64
        inner.chksum = None
        inner = IP(bytes(inner))
    if sa.mode != TRANSPORT:
        return scenario.outbound(sa, inner=inner)
    frame = Frame(PORT_HOST_IN, sa.tenant, l2_header(()) / inner)
    frame.sa, frame.sa_valid = sa.index, 1
    frame.describe()
    frame.expected = frame.data
    scenario.frames.append(frame)
    return frame


def transport_fragments(scenario):
    """Fragments under transport SAs of tenants with each default, beside fragments under tunnel
    SAs and whole packets that must take the next sequence numbers."""
    for tenant, default in ((1, DEFAULT_EXCEPTION), (2, DEFAULT_BYPASS), (3, DEFAULT_DROP)):
        scenario.tenant(tenant, default, tenant * 16, 16)
        transport = scenario.add_sa(tenant * 16, tenant, DIR_OUT, GCM256, TRANSPORT, 0, 0)
        transport.life = [0, 0, 0, 3]
        tunnel = scenario.add_sa(tenant * 16 + 1, tenant, DIR_OUT, GMAC256, TUNNEL6, 0, 0)
        for kind in ("first", "v6", "later"):
            outbound_fragment(scenario, transport, kind)
            outbound_fragment(scenario, tunnel, kind)
        for _ in range(3):
            scenario.outbound(transport)
            scenario.outbound(tunnel)


def lease_unusable(scenario):
    """Tenant 6 with an inbound SA 9 that commands refill after FLUSH, and tenant 44 adding an
    outbound SA 7 over an invalid record that holds an old lease."""
    scenario.tenant(6, DEFAULT_DROP, 8, 8)
    scenario.tenant(44, DEFAULT_DROP, 0, 8)
    inbound = scenario.add_sa(9, 6, DIR_IN, GCM256, TUNNEL4, 0, 0)
    added = scenario.add_sa(7, 44, DIR_OUT, GMAC256, TUNNEL6, 0, 0, phase=1)
    for group in (1, 2):
        for _ in range(3):
            mem_inbound(scenario, inbound, group)
    for _ in range(3):
        mem_outbound(scenario, added, 3)


def update_lifetime(scenario, rounds):
    """Tenant 57 with one outbound SA per round. Each round warms its SA, flushes, sends four
    frames that miss and six more beside an SA_UPDATE that sets a hard limit of 40 packets, then
    30 frames that the limit must let through."""
    scenario.tenant(57, DEFAULT_DROP, 0, 128)
    for round_number in range(rounds):
        sa = scenario.add_sa(round_number + 1, 57, DIR_OUT, GCM256, TUNNEL4, 0, 0)
        update = sa.rekeyed(scenario.rng)
        update.life = [0, 0, 0, 40]
        scenario.sas.append(update)
        base = 10 * round_number
        for group, count, length in ((1, 20, 1000), (2, 4, 1400), (3, 6, 1400), (4, 30, 600)):
            for _ in range(count):
                frame = scenario.outbound(sa, length=length, v6=False,
                                          update=update if group > 1 else None)
                mem_group(frame, base + group)


def routing_header(scenario, sa, kind, count, segments_left):
    """A routing header of type kind (4 as a segment routing header) with count addresses."""
    rng = scenario.rng
    addresses = ["2001:db8:e:%x:%x::%x" % (sa.tenant, position, rng.randrange(1, 0xFFFF))
                 for position in range(count)]
    if kind == 4:
        return IPv6ExtHdrSegmentRouting(addresses=addresses, segleft=segments_left)
    return IPv6ExtHdrRouting(type=kind, addresses=addresses, segleft=segments_left)


def word_sum(data):
    total = sum(int.from_bytes(data[i:i + 2], "big") for i in range(0, len(data), 2))
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def upper_layer(wire):
    """Next header and offset of the upper layer of an IPv6 packet without a fragment header."""
    next_header, offset = wire[6], 40
    while next_header in (0, 43, 60):
        next_header, offset = wire[offset], offset + 8 * (wire[offset + 1] + 1)
    return next_header, offset


def pseudo_destination(wire):
    """The pseudo-header destination of an IPv6 packet (RFC 8200 section 8.1): the last address
    of a type 0 routing header, the home address of type 2 or segment list [0] of type 4 when
    segments left is not zero, else the destination address."""
    destination = wire[24:40]
    next_header, offset = wire[6], 40
    while next_header in (0, 43, 60):
        if next_header == 43 and wire[offset + 3] != 0:
            kind, length = wire[offset + 2], wire[offset + 1]
            if kind == 0:
                last = offset + 8 + 16 * (length // 2 - 1)
                destination = wire[last:last + 16]
            elif kind in (2, 4):
                destination = wire[offset + 8:offset + 24]
            else:
                sys.exit("gen_traffic: no final destination for a routing header of type %d" % kind)
        next_header, offset = wire[offset], offset + 8 * (wire[offset + 1] + 1)
    return destination


def check_udp6_checksum(frame):
    """Stop unless the UDP checksum of scapy's expected frame is the one over the final destination.
    Scapy takes the last address of every routing header other than type 4, of type 3 as well,
    so its result is checked here against the rule of each type."""
    packet = Ether(frame.expected)
    wire = bytes(packet[IPv6])
    next_header, offset = upper_layer(wire)
    if next_header != socket.IPPROTO_UDP:
        sys.exit("gen_traffic: sequence number %d sealed without a UDP header" % frame.gen_seq)
    datagram = bytearray(wire[offset:40 + int.from_bytes(wire[4:6], "big")])
    datagram[6:8] = bytes(2)
    header = wire[8:24] + pseudo_destination(wire) + len(datagram).to_bytes(4, "big") + bytes(3) + \
        bytes([socket.IPPROTO_UDP])
    if len(datagram) % 2:
        datagram += bytes(1)
    expected = (~word_sum(header + bytes(datagram)) & 0xFFFF) or 0xFFFF
    if packet[UDP].chksum != expected:
        sys.exit("gen_traffic: scapy's UDP checksum %04x differs from %04x over the final destination"
                 % (packet[UDP].chksum, expected))


def extension_chain(scenario, sa, chain, routing=(0, 1, 1), proto=None):
    """An IPv6 packet of an outbound transport SA with the extension headers named in chain and a
    routing header of the given type, address count and segments left. Under UDP encapsulation a
    routing header that still has segments to visit and is of a type without a known final
    destination leaves the packet to the tenant default."""
    rng = scenario.rng
    kind, _, segments_left = routing
    routed = "rt" in chain and segments_left != 0
    while True:
        inner, _ = inner_packet(rng, rng.randrange(200, 900), True, sa.tenant, proto)
        header = inner.copy()
        header.remove_payload()
        del header.nh
        del header.plen
        packet = header
        for name in chain:
            if name == "hbh":
                packet = packet / IPv6ExtHdrHopByHop(options=[PadN(optdata=bytes(4))])
            elif name == "dst":
                packet = packet / IPv6ExtHdrDestOpt(options=[PadN(optdata=bytes(rng.choice((4, 12))))])
            else:
                packet = packet / routing_header(scenario, sa, *routing)
        packet = IPv6(bytes(packet / inner.payload))

        # Draw again when the final destination sums like the destination address, so that a
        # checksum over the wrong one always differs
        wire = bytes(packet)
        if not routed or kind not in (0, 2, 4) or word_sum(pseudo_destination(wire)) != word_sum(wire[24:40]):
            break

    # Ports past the parse window
    if 14 + upper_layer(wire)[1] + 4 > 256:
        frame = unprotected_transport(scenario, sa, packet)
        frame.fragment, frame.expected, frame.window = 0, b"", 1
        return frame

    if sa.natt and routed and kind not in (0, 2, 4):
        return unprotected_transport(scenario, sa, packet)
    frame = scenario.outbound(sa, inner=packet)
    if sa.natt:
        check_udp6_checksum(frame)
    return frame


def unprotected_transport(scenario, sa, packet):
    """A packet that a transport SA cannot protect, which leaves by the tenant default. The model
    keeps such a packet to the same rule as a fragment under a transport SA, so it is flagged as one."""
    frame = Frame(PORT_HOST_IN, sa.tenant, l2_header(()) / packet)
    frame.sa, frame.sa_valid = sa.index, 1
    frame.describe()
    frame.fragment = 1
    frame.expected = frame.data
    scenario.frames.append(frame)
    return frame


EXTENSION_CHAINS = [("hbh", "dst", "rt"), ("dst", "rt"), ("dst", "rt", "dst"), ("hbh", "rt", "dst"),
                    ("rt", "dst"), ("hbh", "dst"), ("dst",), ("hbh",)]
ROUTING_CHAINS = [("rt",), ("hbh", "rt"), ("dst", "rt", "dst"), ("hbh", "dst", "rt")]

# Type, address count and segments left of each routing header, with a final destination first
FINAL_ROUTING = [(0, 1, 1), (0, 2, 2), (0, 3, 3), (2, 1, 1), (4, 2, 1), (4, 3, 2)]
ROUTING_HEADERS = FINAL_ROUTING + [(0, 2, 0), (2, 1, 0), (4, 2, 0), (3, 1, 1)]


def transport6_chains(scenario, routed_udp):
    """IPv6 transport SAs, plain and UDP-encapsulated, on packets whose chains mix hop-by-hop,
    destination options and routing headers. Without routed_udp the UDP-encapsulated SA skips the
    chains with a routing header, whose UDP checksum needs the final destination. With it the
    routing headers of the chains take each type that has a final destination in turn, and the
    chains of one routing header alone and after hop-by-hop are added."""
    scenario.tenant(1, DEFAULT_DROP, 0, 16)
    plain = scenario.add_sa(1, 1, DIR_OUT, GCM256, TRANSPORT, 0, 0)
    natt = scenario.add_sa(2, 1, DIR_OUT, GMAC256, TRANSPORT, 1, 0)
    chains = EXTENSION_CHAINS + ROUTING_CHAINS[:2] if routed_udp else EXTENSION_CHAINS
    for sa in (plain, natt):
        sa.outer_v6 = True
        routed = 0
        for chain in chains:
            if routed_udp:
                extension_chain(scenario, sa, chain, FINAL_ROUTING[routed % len(FINAL_ROUTING)])
                routed += "rt" in chain
            elif sa is plain or "rt" not in chain:
                extension_chain(scenario, sa, chain)


def transport6_routing(scenario):
    """Outbound IPv6 transport SAs with UDP encapsulation under the exception and the drop default,
    and one without it, on four chains, each with every routing header of ROUTING_HEADERS. The
    UDP-encapsulated SAs take a routing header of type 3 with segments left to the tenant default
    and keep their numbers and lifetime counts for the others, which their hard limits check.
    Routing headers of 11 and 12 addresses end the UDP-encapsulated traffic at each side of the
    parse window."""
    scenario.tenant(1, DEFAULT_EXCEPTION, 0, 16)
    scenario.tenant(2, DEFAULT_DROP, 16, 16)
    exception = scenario.add_sa(1, 1, DIR_OUT, GCM256, TRANSPORT, 1, 0)
    drop = scenario.add_sa(17, 2, DIR_OUT, GMAC128, TRANSPORT, 1, 0)
    plain = scenario.add_sa(2, 1, DIR_OUT, GCM128, TRANSPORT, 0, 0)
    for sa in (exception, drop, plain):
        sa.outer_v6 = True

    # Interleave the three SAs frame by frame
    for chain in ROUTING_CHAINS:
        for routing in ROUTING_HEADERS:
            for sa in (exception, drop, plain):
                extension_chain(scenario, sa, chain, routing, "tcp")

    # Routing headers at the parse window edges, ports ending 250 and 258 bytes into the frame
    extension_chain(scenario, exception, ("hbh", "rt"), (0, 11, 11), "tcp")
    extension_chain(scenario, exception, ("rt",), (0, 12, 12), "tcp")

    # Hard limits that a charge for an unprotected packet would reach too early
    for sa in (exception, drop):
        sa.life = [0, 0, 0, sum(1 for frame in scenario.frames if frame.sa == sa.index and frame.gen_seq)]


def throughput_one_sa_64_out(scenario):
    throughput(scenario, [64], [], 3000, tenants=1)


def throughput_one_sa_128(scenario):
    throughput(scenario, [128], [128], 2000, tenants=1)


def throughput_one_sa_1500(scenario):
    throughput(scenario, [1500], [1500], 240, tenants=1)


def throughput_one_sa_9216(scenario):
    throughput(scenario, [9216 + 4], [9216 + 4], 60, tenants=1)


def throughput_one_sa_imix(scenario):
    rng = scenario.rng
    throughput(scenario, imix_sizes(rng, 100), imix_sizes(rng, 100), 1200, inbound_plain=True,
               tenants=1)


def esp_growth_tunnel4(length):
    """Bytes that tunnel-mode ESP over IPv4 adds to a frame of length bytes on the stream."""
    inner = length - 14
    pad = -(inner + 2) % 4
    return 20 + 8 + 8 + pad + 2 + 16


def sized_minimums(weights, lengths, quantum=1024, inflight=32768):
    """buf_min of each tenant by the specification's sizing rule: in each direction one DRR turn
    and the next frame, plus the weighted share of the in-flight limit, and twice the larger
    direction, because the tenants split the minimum into one half for each direction. lengths
    are the frames' bytes on the ingress port. A turn is counted in the bytes DRR charges (with
    the ESP growth outbound), and the in-flight share in port bytes, which the in-flight count
    holds."""
    def ceil_div(numerator, denominator):
        return -(-numerator // denominator)

    total = sum(weights)
    minimums = []
    for weight, length in zip(weights, lengths):
        needs = []
        for charged in (length + esp_growth_tunnel4(length), length):
            pages = ceil_div(charged, PAGE_BYTES)
            turn = ceil_div(weight * quantum, charged)
            needs.append((turn + 1) * pages + ceil_div(weight * inflight * pages, total * length))
        minimums.append(2 * max(needs))
    return minimums


def fairness_two_way_sized(scenario):
    """fairness_two_way with buffer minimums from sized_minimums, offering enough for the windows
    measured and the lead before them at 150 Gb/s."""
    weights = [1, 1, 2, 2, 4, 4, 8, 8]
    sizes = [1518, 594, 594, 9216, 1518, 9216, 594, 1518]
    minimums = sized_minimums(weights, [size - 4 for size in sizes])
    total = sum(minimums) + 2 * RESERVE_PAGES
    if total > BUFFER_PAGES:
        sys.exit("gen_traffic: minimums of %d pages and reserves do not fit in %d pages" % (
            sum(minimums), BUFFER_PAGES))
    print("gen_traffic: buffer minimums %s, %d pages with the reserves" % (minimums, total))
    cycles = FAIR_LEAD_CYCLES + scenario.windows * FAIR_WINDOW_CYCLES
    limit = int(cycles * 150e9 / 8 / 425e6 * 1.05)
    fairness_two_way(scenario, buf_min=minimums, limit=limit, buf_min_split=1)
    scenario.side_files[".keystream"] = keystream_lines(scenario)


def chacha_fingerprint(sa, seq):
    """ChaCha20 keystream of bytes 48 to 63 of the ESP payload, the end of block counter 1."""
    nonce = (1).to_bytes(4, "little") + sa.salt + seq.to_bytes(8, "big")
    encryptor = Cipher(algorithms.ChaCha20(sa.key, nonce), mode=None).encryptor()
    return encryptor.update(bytes(64))[48:64]


def keystream_lines(scenario):
    """For every outbound SA and sequence number it will use, the AES-GCM keystream block that
    encrypts bytes 48 to 63 of the ESP payload (counter 5). With it the testbench finds which input
    frame an egress frame carries, and so which frames admission refused."""
    lines = []
    for sa in scenario.sas:
        if sa.direction != DIR_OUT:
            continue
        used = sum(1 for frame in scenario.frames if frame.port == PORT_HOST_IN and frame.sa == sa.index)
        encryptor = Cipher(algorithms.AES(sa.key), modes.ECB()).encryptor()
        for seq in range(1, used + 1):
            if sa.suite == CHACHA:
                lines.append("keystream %d %d %s" % (sa.index, seq, chacha_fingerprint(sa, seq).hex()))
                continue
            block = sa.salt + seq.to_bytes(8, "big") + FINGERPRINT_COUNTER.to_bytes(4, "big")
            lines.append("keystream %d %d %s" % (sa.index, seq, encryptor.update(block).hex()))
    return lines


SCENARIOS.update(throughput_one_sa_64_out=throughput_one_sa_64_out,
                 throughput_one_sa_128=throughput_one_sa_128,
                 throughput_one_sa_1500=throughput_one_sa_1500,
                 throughput_one_sa_9216=throughput_one_sa_9216,
                 throughput_one_sa_imix=throughput_one_sa_imix,
                 fairness_two_way_sized=fairness_two_way_sized,
                 aes128_key=aes128_key,
                 transport_fragments=transport_fragments,
                 lease_unusable=lease_unusable,
                 lease_unusable_error=lease_unusable,
                 update_lifetime=lambda scenario: update_lifetime(scenario, 4),
                 update_lifetime_random=lambda scenario: update_lifetime(scenario, 12),
                 update_lifetime_sweep=lambda scenario: update_lifetime(scenario, 64),
                 transport6_ext_order=lambda scenario: transport6_chains(scenario, True),
                 transport6_esp_placement=lambda scenario: transport6_chains(scenario, False),
                 transport6_routing=transport6_routing)


# Overlapping tenant ranges
DROP_UNKNOWN_SPI = 3
DROP_OWNERSHIP = 5
STATUS_OK = 0
STATUS_OWNERSHIP = 1
COUNTERS = 14


class Ledger:
    """The per-tenant counters that every frame of a scenario should leave, by the specification's
    classification and dispatch rules, and the status that every command should complete with."""

    def __init__(self, scenario):
        self.scenario = scenario
        self.counts = {}
        self.lines = []

    def range_holds(self, tenant, index):
        for (phase, number), (_, _, sa_base, sa_count) in self.scenario.tenants.items():
            if phase == 0 and number == tenant:
                return sa_base <= index < sa_base + sa_count
        return False

    def charge(self, tenant, direction, counter, amount=1):
        values = self.counts.setdefault((tenant, direction), [0] * COUNTERS)
        values[counter] += amount

    def sent(self, frame, direction):
        self.charge(frame.tenant, direction, 0)
        self.charge(frame.tenant, direction, 1, len(frame.expected))

    def dropped(self, frame, direction, reason):
        frame.expected = b""
        self.charge(frame.tenant, direction, reason + 1)

    def snapshot(self, group):
        for phase, tenant in sorted(self.scenario.tenants):
            for direction in (DIR_OUT, DIR_IN):
                values = self.counts.get((tenant, direction), [0] * COUNTERS)
                if phase == 0:
                    self.lines.append("counters %d %d %d %s" % (group, tenant, direction,
                                                                " ".join(str(value) for value in values)))

    def command(self, kind, tenant, index, first_frame):
        """Queue a command beside the group that starts at first_frame, with its expected status."""
        if kind == "OVERLAP_FLUSH":
            status = STATUS_OK
        elif not self.range_holds(tenant, index):
            status = STATUS_OWNERSHIP
        else:
            owner = [sa.tenant for sa in self.scenario.sas if sa.index == index and sa.phase == 0]
            status = STATUS_OK if owner == [tenant] else STATUS_OWNERSHIP
        self.lines.append("status %d %d" % (len(self.scenario.commands), status))
        self.scenario.commands.append((kind, 0, tenant, index, first_frame))

    def write(self):
        self.scenario.side_files[".outcomes"] = self.lines


def owned_outbound(scenario, ledger, sa, group):
    frame = scenario.outbound(sa, length=scenario.rng.randrange(64, 1000))
    ledger.sent(frame, DIR_OUT)
    return mem_group(frame, group)


def owned_inbound(scenario, ledger, sa, group):
    frame = scenario.inbound(sa, length=scenario.rng.randrange(64, 1000))
    ledger.sent(frame, DIR_IN)
    return mem_group(frame, group)


def naming_outbound(scenario, ledger, tenant, sa, group):
    """An outbound frame of tenant that names sa without owning it as an outbound SA. Outside the
    tenant's range or on another tenant's record it is an OWNERSHIP drop, and on the tenant's own
    inbound SA an SA_INVALID drop."""
    frame = scenario.outbound_plain(tenant, APPLY, sa_index=sa.index,
                                    length=scenario.rng.randrange(64, 1000))
    if not ledger.range_holds(tenant, sa.index) or sa.tenant != tenant:
        ledger.dropped(frame, DIR_OUT, DROP_OWNERSHIP)
    else:
        ledger.dropped(frame, DIR_OUT, DROP_SA_INVALID)
    return mem_group(frame, group)


def foreign_inbound(scenario, ledger, tenant, sa, group):
    """An inbound ESP frame sealed under sa but arriving for another tenant, whose SPI table the
    SPI is not in."""
    if any(other.spi == sa.spi and other.tenant == tenant and other.direction == DIR_IN
           for other in scenario.sas):
        sys.exit("gen_traffic: tenant %d holds SPI %x as well" % (tenant, sa.spi))
    frame = scenario.inbound(sa, length=scenario.rng.randrange(64, 1000))
    frame.tenant = tenant
    ledger.dropped(frame, DIR_IN, DROP_UNKNOWN_SPI)
    return mem_group(frame, group)


def overlap_pair(scenario):
    """Tenant 30 on SA indices 1,000 to 1,099 and tenant 31 on 1,050 to 1,149, with outbound SA
    1,060 of tenant 31 and the record an SA_UPDATE of it would install."""
    scenario.tenant(30, DEFAULT_DROP, 1000, 100)
    scenario.tenant(31, DEFAULT_DROP, 1050, 100)
    shared = scenario.add_sa(1060, 31, DIR_OUT, GCM256, TUNNEL4, 0, 0)
    scenario.sas.append(shared.rekeyed(scenario.rng))
    return shared


def overlap_steps(scenario, mix):
    """Two frames of tenant 31 warm SA 1,060 (group 1), which the testbench then flushes. Group 2
    holds the frames of mix in order ("own" for tenant 31, "other" for tenant 30), and group 3 three
    more frames of tenant 31."""
    ledger = Ledger(scenario)
    shared = overlap_pair(scenario)
    for _ in range(2):
        owned_outbound(scenario, ledger, shared, 1)
    ledger.snapshot(1)
    for sender in mix:
        if sender == "own":
            owned_outbound(scenario, ledger, shared, 2)
        else:
            naming_outbound(scenario, ledger, 30, shared, 2)
    ledger.snapshot(2)
    for _ in range(3):
        owned_outbound(scenario, ledger, shared, 3)
    ledger.snapshot(3)
    ledger.write()


def overlap_command(scenario):
    """As overlap_steps with no frame in group 2, where the testbench issues a command of tenant 30
    on SA 1,060 instead."""
    overlap_steps(scenario, [])
    scenario.side_files[".outcomes"].append("status 0 %d" % STATUS_OWNERSHIP)


def overlap_inbound(scenario):
    """Inbound SA 1,070 of tenant 31, inside tenant 30's range as well, beside outbound SA 1,060.
    After a flush, group 2 mixes in random order frames of tenant 31 on both SAs, outbound frames
    of both tenants that name the inbound SA, and inbound frames of tenant 30 under its SPI.
    Group 3 repeats the mix with the foreign frames first."""
    rng = scenario.rng
    ledger = Ledger(scenario)
    outbound = overlap_pair(scenario)
    inbound = scenario.add_sa(1070, 31, DIR_IN, GCM128, TUNNEL6, 1, 0)
    for _ in range(2):
        owned_outbound(scenario, ledger, outbound, 1)
        owned_inbound(scenario, ledger, inbound, 1)
    ledger.snapshot(1)

    senders = ["in"] * 5 + ["other_out"] * 3 + ["own_wrong_way"] * 2 + ["other_in"] * 2 + ["out"] * 2
    rng.shuffle(senders)
    for group, order in ((2, senders), (3, ["other_out", "other_in", "in", "in", "in", "out", "out"])):
        for sender in order:
            if sender == "in":
                owned_inbound(scenario, ledger, inbound, group)
            elif sender == "out":
                owned_outbound(scenario, ledger, outbound, group)
            elif sender == "other_out":
                naming_outbound(scenario, ledger, 30, inbound, group)
            elif sender == "own_wrong_way":
                naming_outbound(scenario, ledger, 31, inbound, group)
            else:
                foreign_inbound(scenario, ledger, 30, inbound, group)
        ledger.snapshot(group)
    ledger.write()


OVERLAP_GROUPS = 10


def overlap_random(scenario):
    """Tenants 30, 31 and 32 whose ranges share indices 1,080 to 1,099, each owning two outbound
    SAs and one inbound SA there, and tenant 31 one more outbound SA below 1,080 that tenant 32 cannot
    name. Every group sends random frames of the tenants on every SA, owned or not, and beside it
    the testbench may flush one tenant, which sends nothing in that group, and reads SA counters
    of random tenants."""
    rng = scenario.rng
    ledger = Ledger(scenario)
    scenario.tenant(30, DEFAULT_DROP, 1000, 100)
    scenario.tenant(31, DEFAULT_DROP, 1050, 100)
    scenario.tenant(32, DEFAULT_DROP, 1080, 60)
    tenants = (30, 31, 32)
    indices = rng.sample(range(1080, 1100), 9)
    sas = []
    for number, tenant in enumerate(tenants):
        for direction in (DIR_OUT, DIR_OUT, DIR_IN):
            mode = rng.choice((TUNNEL4, TUNNEL6, TRANSPORT))
            sas.append(scenario.add_sa(indices.pop(), tenant, direction, rng.choice((GCM128, GCM256)),
                                       mode, rng.randrange(2), 0))
    sas.append(scenario.add_sa(rng.randrange(1050, 1080), 31, DIR_OUT, GCM256, TUNNEL4, 0, 0))

    for group in range(1, OVERLAP_GROUPS + 1):
        first = len(scenario.frames)
        flushed = rng.choice(tenants) if rng.random() < 0.75 else None
        senders = [tenant for tenant in tenants if tenant != flushed]
        named = set()
        for _ in range(rng.randrange(10, 17)):
            tenant = rng.choice(senders)
            sa = rng.choice(sas)
            named.add(sa.index)
            if sa.direction == DIR_OUT and sa.tenant == tenant:
                owned_outbound(scenario, ledger, sa, group)
            elif sa.direction == DIR_OUT:
                naming_outbound(scenario, ledger, tenant, sa, group)
            elif sa.tenant == tenant and rng.random() < 0.7:
                owned_inbound(scenario, ledger, sa, group)
            elif sa.tenant == tenant or rng.random() < 0.5:
                naming_outbound(scenario, ledger, tenant, sa, group)
            else:
                foreign_inbound(scenario, ledger, tenant, sa, group)
        ledger.snapshot(group)

        # A read by the owner only of an SA the group leaves alone, so that its counters are known
        if flushed is not None:
            ledger.command("OVERLAP_FLUSH", flushed, 0, first)
        for _ in range(rng.randrange(1, 3)):
            tenant = rng.choice(tenants)
            choices = [sa for sa in sas if sa.tenant != tenant or sa.index not in named]
            ledger.command("OVERLAP_STATS", tenant, rng.choice(choices).index, first)
    ledger.write()


SCENARIOS.update(overlap_frame=lambda scenario: overlap_steps(scenario, ["other"]),
                 overlap_stats_read=overlap_command,
                 overlap_update=overlap_command,
                 overlap_delete=overlap_command,
                 overlap_slow_fill=lambda scenario: overlap_steps(scenario, ["other", "own", "own", "own"]),
                 overlap_flush_other=lambda scenario: overlap_steps(scenario, ["own", "own", "other", "own"]),
                 overlap_flush_owner=lambda scenario: overlap_steps(scenario, ["own", "own", "other", "own"]),
                 overlap_inbound=overlap_inbound,
                 overlap_random=overlap_random)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--windows", type=int, default=1, help="fairness windows to outlast")
    parser.add_argument("--suite", choices=SUITE_OPTIONS, default="aes",
                        help="AES suites as written, or ChaCha20-Poly1305 on every SA or every other SA")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    scenario = Scenario(rng)
    scenario.windows = args.windows
    scenario.suite = args.suite
    SCENARIOS[args.scenario](scenario)
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    # Write beside the target and rename, so that runs sharing a file never read it half written
    part = "%s.%d.part" % (args.out, os.getpid())
    scenario.write(part)
    os.replace(part, args.out)
    for suffix, lines in scenario.side_files.items():
        part = "%s%s.%d.part" % (args.out, suffix, os.getpid())
        with open(part, "w") as handle:
            handle.writelines(line + "\n" for line in lines)
        os.replace(part, args.out + suffix)
    outbound = sum(1 for frame in scenario.frames if frame.port == PORT_HOST_IN)
    print("gen_traffic: %s seed %d: %d SAs, %d outbound and %d inbound frames in %s" % (
        args.scenario, args.seed, len(scenario.sas), outbound, len(scenario.frames) - outbound,
        args.out))


if __name__ == "__main__":
    sys.exit(main())
