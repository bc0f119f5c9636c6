#!/usr/bin/env python3
"""Write ESP lane packets with the frames expected back from the packet buffer.

Expected frames come from scapy's SecurityAssociation. Every ICV is also
recomputed with the cryptography package's AESGCM or ChaCha20Poly1305 and
must agree.
"""

import argparse
import ipaddress
import os
import random
import sys

from cryptography.hazmat.primitives.ciphers.aead import AESGCM, ChaCha20Poly1305
from scapy.layers.inet import IP, TCP, UDP, IPOption_NOP
from scapy.layers.inet6 import (IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrHopByHop, IPv6ExtHdrRouting,
                                IPv6ExtHdrSegmentRouting)
from scapy.layers.ipsec import ESP, SecurityAssociation, _ESPPlain
from scapy.layers.l2 import Dot1Q, Ether

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "lane"))
from gen_vectors import h_powers, key_schedule  # noqa: E402

WORD = 16
ICV = 16
ESP_HEADER = 8
IV = 8
UDP_HEADER = 8
MODES = {"tunnel4": 0, "tunnel6": 1, "transport": 2}
SUITES = {(128, False): 0, (256, False): 1, (128, True): 2, (256, True): 3}
SUITE_CHACHA = 4
ROUND_KEYS = 15
H_POWERS = 4
L3 = {4: 1, 6: 2}
NATT_PORT = 4500
UDP_PROTOCOL = 17


def words(data):
    """Hex words of 16 bytes, first byte lowest, as the testbench reads them."""
    data = data + bytes(-len(data) % WORD)
    return [data[i:i + WORD][::-1].hex() for i in range(0, len(data), WORD)]


def make_sa(rng, features, chacha=None):
    mode = rng.choice(features["modes"])
    sa = {
        "mode": mode,
        "bits": rng.choice((128, 256)),
        "gmac": rng.random() < features["gmac"],
        "natt": rng.random() < features["natt"],
        "esn": rng.random() < features["esn"],
        "spi": rng.randrange(1, 1 << 32),
        "salt": rng.randbytes(4),
        "ttl": rng.randrange(1, 256),
        "dscp": rng.randrange(64),
        "sport": rng.randrange(1024, 65536),
        "dport": NATT_PORT,
        "src4": "192.0.2.%d" % rng.randrange(1, 255),
        "dst4": "198.51.100.%d" % rng.randrange(1, 255),
        "src6": "2001:db8::%x" % rng.randrange(1, 65535),
        "dst6": "2001:db8:1::%x" % rng.randrange(1, 65535),
    }
    # Draw the suite only where a scenario asks for ChaCha20, so AES scenarios keep their packets
    if chacha is None:
        chacha = features.get("chacha", 0) > 0 and rng.random() < features["chacha"]
    sa["chacha"] = chacha
    if sa["chacha"]:
        sa["bits"] = 256
        sa["gmac"] = False
    sa["key"] = rng.randbytes(sa["bits"] // 8)
    high = rng.randrange(0, 1 << 32) if sa["esn"] else 0
    sa["seq"] = (high << 32) | rng.randrange(1, 1 << 32)
    return sa


def inner_packet(rng, version, size, extension):
    if version == 4:
        options = [IPOption_NOP()] * (4 * rng.randrange(0, 3))
        header = IP(src="10.%d.%d.%d" % tuple(rng.randrange(256) for _ in range(3)), dst="10.9.8.7",
                    ttl=rng.randrange(1, 255), tos=rng.randrange(256), options=options)
    else:
        header = IPv6(src="fd00::%x" % rng.randrange(1, 65535), dst="fd00::1",
                      hlim=rng.randrange(1, 255), tc=rng.randrange(256))
        if extension and rng.randrange(3) == 0:
            header = header / IPv6ExtHdrHopByHop()
    header = header / UDP(sport=rng.randrange(1024, 65535), dport=4791)
    body = max(0, size - len(header))
    return IP(bytes(header / rng.randbytes(body))) if version == 4 else \
        IPv6(bytes(header / rng.randbytes(body)))


def routed_packet(rng, size):
    """IPv6 packet with a routing header in one of the chains that keep it in clear, ending in
    TCP."""
    chain = rng.choice(([43], [0, 43], [60, 43, 60], [0, 60, 43]))
    kind = rng.choice(("source", "home", "segment", "spent"))
    def some(count):
        return ["2001:db8:%x::%x" % (rng.randrange(65536), rng.randrange(1, 65536))
                for _ in range(count)]
    header = IPv6(src="fd00::%x" % rng.randrange(1, 65535), dst="fd00::1",
                  hlim=rng.randrange(1, 255), tc=rng.randrange(256))
    for number in chain:
        if number == 0:
            header = header / IPv6ExtHdrHopByHop()
        elif number == 60:
            header = header / IPv6ExtHdrDestOpt()
        elif kind == "source":
            count = rng.randrange(1, 4)
            header = header / IPv6ExtHdrRouting(type=0, segleft=count, addresses=some(count))
        elif kind == "home":
            header = header / IPv6ExtHdrRouting(type=2, segleft=1, addresses=some(1))
        elif kind == "segment":
            count = rng.randrange(2, 4)
            header = header / IPv6ExtHdrSegmentRouting(segleft=count - 1, addresses=some(count))
        else:
            header = header / IPv6ExtHdrRouting(type=0, segleft=0, addresses=some(2))
    header = header / TCP(sport=rng.randrange(1024, 65535), dport=rng.randrange(1, 1024))
    body = max(0, size - len(header))
    return IPv6(bytes(header / rng.randbytes(body)))


def dst_adjust(ip_bytes):
    """Ones-complement sum that turns the header's Destination Address into the final
    destination of the last routing header with segments left (RFC 8200 section 8.1)."""
    final = None
    protocol, position = ip_bytes[6], 40
    while protocol in (0, 43, 60):
        length = 8 * (ip_bytes[position + 1] + 1)
        if protocol == 43 and ip_bytes[position + 3] != 0:
            kind = ip_bytes[position + 2]
            start = position + 8 if kind == 4 else position + length - 16
            final = ip_bytes[start:start + 16]
        protocol = ip_bytes[position]
        position += length
    if final is None:
        return 0
    total = sum(int.from_bytes(final[i:i + 2], "big") for i in range(0, 16, 2))
    total += sum(0xFFFF - int.from_bytes(ip_bytes[24 + i:26 + i], "big") for i in range(0, 16, 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def association(sa, outer, ecn):
    # DSCP comes from the SA and ECN from the inner header
    if sa["mode"] == "transport":
        tunnel = None
    elif outer == 4:
        tunnel = IP(src=sa["src4"], dst=sa["dst4"], ttl=sa["ttl"], tos=sa["dscp"] << 2 | ecn, id=0,
                    flags="DF")
    else:
        tunnel = IPv6(src=sa["src6"], dst=sa["dst6"], hlim=sa["ttl"], tc=sa["dscp"] << 2 | ecn,
                      fl=0)
    natt = UDP(sport=sa["sport"], dport=sa["dport"]) if sa["natt"] else None
    algorithm = "AES-NULL-GMAC" if sa["gmac"] else "AES-GCM"
    if sa["chacha"]:
        algorithm = "CHACHA20-POLY1305"
    return SecurityAssociation(ESP, spi=sa["spi"], crypt_algo=algorithm,
                               crypt_key=sa["key"] + sa["salt"], tunnel_header=tunnel,
                               nat_t_header=natt, esn_en=sa["esn"], esn=sa["seq"] >> 32)


def header_offsets(ip_bytes, version):
    """Offsets inside an IP packet: insertion point after the last hop-by-hop or routing header,
    and the next header byte before it."""
    if version == 4:
        return 4 * (ip_bytes[0] & 0x0F), 9
    insert, next_header = 40, 6
    protocol, position = ip_bytes[6], 40
    while protocol in (0, 43, 60):
        length = 8 * (ip_bytes[position + 1] + 1)
        if protocol in (0, 43):
            insert, next_header = position + length, position
        protocol = ip_bytes[position]
        position += length
    return insert, next_header


def seal(sa, plain_ip, iv, outer, ecn):
    """ESP packet from scapy, with the IPv6 UDP checksum filled in by scapy."""
    low = sa["seq"] & 0xFFFFFFFF
    sealed = association(sa, outer, ecn).encrypt(plain_ip, seq_num=low, iv=iv,
                                                 esn_en=sa["esn"], esn=sa["seq"] >> 32)
    sealed = IP(bytes(sealed)) if outer == 4 else IPv6(bytes(sealed))
    if sa["natt"] and outer == 6:
        del sealed[UDP].chksum
    return bytes(sealed)


def seal_routed(sa, plain_ip, iv, ecn):
    """Transport ESP in UDP behind a routing header, with the UDP checksum from scapy.

    scapy's SA places ESP wrongly around a segment routing header and names ESP instead of UDP
    in the header before it, so its ESP steps run on the text after the insertion point and the
    clear headers are joined back before scapy rebuilds the lengths and the checksum.
    """
    plain = bytes(plain_ip)
    insert, next_header = header_offsets(plain, 6)
    association_ = association(sa, 6, ecn)
    esp = _ESPPlain(spi=sa["spi"], seq=sa["seq"] & 0xFFFFFFFF, iv=iv, data=plain[insert:],
                    nh=plain[next_header])
    esp = association_.crypt_algo.pad(esp)
    esp = association_.crypt_algo.encrypt(association_, esp, association_.crypt_key,
                                          association_.crypt_icv_size, esn_en=sa["esn"],
                                          esn=sa["seq"] >> 32)
    association_.auth_algo.sign(esp, association_.auth_key, esn_en=sa["esn"], esn=sa["seq"] >> 32)
    text = bytes(esp)
    clear = bytearray(plain[:insert])
    clear[next_header] = UDP_PROTOCOL
    clear[4:6] = (insert - 40 + UDP_HEADER + len(text)).to_bytes(2, "big")
    udp = UDP(sport=sa["sport"], dport=sa["dport"], len=UDP_HEADER + len(text), chksum=0)
    joined = IPv6(bytes(clear) + bytes(udp) + text)
    del joined[UDP].chksum
    return bytes(IPv6(bytes(joined)))


def esp_aad(sa, esp):
    return esp[:4] + ((sa["seq"] >> 32).to_bytes(4, "big") if sa["esn"] else b"") + esp[4:8]


def protect(sa, iv, aad, text):
    """Ciphertext (or the text itself under GMAC) followed by the ICV, from AESGCM or
    ChaCha20Poly1305."""
    if sa["chacha"]:
        return ChaCha20Poly1305(sa["key"]).encrypt(sa["salt"] + iv, text, aad)
    if sa["gmac"]:
        return text + AESGCM(sa["key"]).encrypt(sa["salt"] + iv, b"", aad + iv + text)
    return AESGCM(sa["key"]).encrypt(sa["salt"] + iv, text, aad)


def check_icv(sa, esp, clear_payload, trailer):
    """Recompute the ICV with AESGCM from the rule of the specification."""
    iv = esp[ESP_HEADER:ESP_HEADER + IV]
    return protect(sa, iv, esp_aad(sa, esp), clear_payload + trailer)[-ICV:] == esp[-ICV:]


def sa_fields(sa, direction, outer, l3, l3_offset, insert, payload, next_header, ecn, iv, adjust):
    # An IPv4 address fills the top 32 bits of the 128-bit field, byte 0 first
    if sa["mode"] == "transport":
        tunnel_src = tunnel_dst = "0" * 32
    elif outer == 4:
        tunnel_src = ipaddress.IPv4Address(sa["src4"]).packed.hex() + bytes(12).hex()
        tunnel_dst = ipaddress.IPv4Address(sa["dst4"]).packed.hex() + bytes(12).hex()
    else:
        tunnel_src = ipaddress.IPv6Address(sa["src6"]).packed.hex()
        tunnel_dst = ipaddress.IPv6Address(sa["dst6"]).packed.hex()
    suite = SUITE_CHACHA if sa["chacha"] else SUITES[(sa["bits"], sa["gmac"])]
    fields = ["P", str(direction), str(MODES[sa["mode"]]), str(suite),
              str(int(sa["esn"])), str(int(sa["natt"])), "%08x" % sa["spi"], sa["salt"].hex(),
              "%016x" % sa["seq"], str(sa["ttl"]), str(sa["dscp"]), str(sa["sport"]),
              str(sa["dport"]), tunnel_src, tunnel_dst, str(L3[l3]), str(l3_offset), str(insert),
              str(payload), str(next_header), str(ecn), iv.hex(), "%04x" % adjust]
    return " ".join(fields)


def key_fields(sa):
    # A ChaCha20 key sits where the first two round keys go, byte 0 first
    if sa["chacha"]:
        rounds = [sa["key"][:16].hex(), sa["key"][16:].hex()] + ["0" * 32] * (ROUND_KEYS - 2)
        return "K 0 %s" % " ".join(rounds + ["0" * 32] * H_POWERS)
    rounds = [rk.hex() for rk in key_schedule(sa["key"])]
    powers = ["%032x" % p for p in h_powers(sa["key"])]
    return "K %d %s" % (int(sa["bits"] == 256), " ".join(rounds + powers))


def make_case(rng, features, size, inbound, fault, chacha=None):
    sa = make_sa(rng, features, chacha)
    routes = features.get("routes", False)
    inner = 6 if routes else rng.choice((4, 6))
    outer = {"tunnel4": 4, "tunnel6": 6, "transport": inner}[sa["mode"]]
    ether = Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")
    if rng.randrange(2):
        ether = ether / Dot1Q(vlan=rng.randrange(1, 4095))
    header = bytes(ether)[:-2]
    ethertype = {4: b"\x08\x00", 6: b"\x86\xdd"}
    # scapy leaves a hop-by-hop header naming ESP in front of a UDP encapsulation header
    plain_ip = inner_packet(rng, inner, size, not (sa["natt"] and sa["mode"] == "transport"))
    if routes:
        plain_ip = routed_packet(rng, size)
    plain = bytes(plain_ip)
    ecn = (plain_ip.tos if inner == 4 else plain_ip.tc) & 0x3
    plain_frame = header + ethertype[inner] + plain
    l3_offset = len(header) + 2

    # Outbound IVs are the sequence number, a peer may pick any IV
    iv = sa["seq"].to_bytes(8, "big") if not inbound else rng.randbytes(IV)
    sealed = seal_routed(sa, plain_ip, iv, ecn) if routes else seal(sa, plain_ip, iv, outer, ecn)
    sealed_frame = header + ethertype[outer] + sealed
    esp_start = header_offsets(sealed, outer)[0] + (UDP_HEADER if sa["natt"] else 0)
    esp = sealed[esp_start:]

    # The payload is the inner packet in tunnel mode, what follows the insertion point otherwise
    if sa["mode"] == "transport":
        insert, _ = header_offsets(plain, inner)
        clear_payload = plain[insert:]
        protocol = plain[header_offsets(plain, inner)[1]]
    else:
        clear_payload = plain
        protocol = 4 if inner == 4 else 41
    pad = -(len(clear_payload) + 2) % 4
    trailer = bytes(range(1, pad + 1)) + bytes([pad, protocol])
    if not check_icv(sa, esp, clear_payload, trailer):
        sys.exit("gen_packets: scapy and the cryptography package disagree on a case of %d bytes" %
                 size)

    icv_ok = pad_ok = compare = 1
    if inbound and fault == "icv":
        tampered = bytearray(sealed_frame)
        tampered[-1 - rng.randrange(ICV)] ^= 1 << rng.randrange(8)
        sealed_frame = bytes(tampered)
        icv_ok = 0
    elif inbound and fault in ("pad", "next"):
        # Reseal a trailer that breaks the rule, with a correct ICV
        if fault == "pad":
            bad_pad = rng.randrange(1, 8)
            body = bytearray(range(1, bad_pad + 1))
            body[rng.randrange(bad_pad)] ^= 0x40
            trailer = bytes(body) + bytes([bad_pad, protocol])
        else:
            trailer = bytes(range(1, pad + 1)) + bytes([pad, rng.choice((6, 17, 59))])
        body = protect(sa, iv, esp_aad(sa, esp), clear_payload + trailer)
        esp = esp[:ESP_HEADER + IV] + body
        fixed = bytearray(sealed[:esp_start] + esp)
        sealed_frame = header + ethertype[outer] + rebuild_lengths(bytes(fixed), outer, sa["natt"])
        pad_ok = 0 if fault == "pad" or sa["mode"] != "transport" else 1
        compare = 0

    if inbound:
        insert, next_offset = header_offsets(sealed, outer)
        fields = sa_fields(sa, 1, outer, outer, l3_offset, l3_offset + insert,
                           l3_offset + esp_start + ESP_HEADER + IV, l3_offset + next_offset, ecn,
                           sealed_frame[l3_offset + esp_start + ESP_HEADER:
                                        l3_offset + esp_start + ESP_HEADER + IV], 0)
        frame, expected = sealed_frame, plain_frame
    else:
        insert, next_offset = header_offsets(plain, inner)
        adjust = dst_adjust(plain) if inner == 6 else 0
        fields = sa_fields(sa, 0, outer, inner, l3_offset, l3_offset + insert, l3_offset,
                           l3_offset + next_offset, ecn, bytes(IV), adjust)
        frame, expected = plain_frame, sealed_frame
    return [fields, key_fields(sa),
            "I %d %s" % (len(frame), " ".join(words(frame))),
            "O %d %s" % (len(expected), " ".join(words(expected))),
            "R %d %d %d" % (icv_ok, pad_ok, compare)]


def rebuild_lengths(packet, version, natt):
    """Let scapy recompute lengths and checksums after the ESP body changed."""
    parsed = IP(packet) if version == 4 else IPv6(packet)
    if version == 4:
        del parsed.len
        del parsed.chksum
    else:
        del parsed.plen
    if natt:
        del parsed[UDP].len
        if version == 6:
            del parsed[UDP].chksum
    return bytes(parsed.__class__(bytes(parsed)))


SCENARIOS = {
    # direction, sizes, features
    "out_tunnel": (False, "mix", {"modes": ["tunnel4", "tunnel6"], "gmac": 0, "natt": 0, "esn": 0}),
    "out_all": (False, "mix", {"modes": list(MODES), "gmac": 0.3, "natt": 0.4, "esn": 0.4}),
    "out_lengths": (False, "lengths", {"modes": list(MODES), "gmac": 0.3, "natt": 0.4, "esn": 0.4}),
    "out_jumbo": (False, "jumbo", {"modes": list(MODES), "gmac": 0.3, "natt": 0.4, "esn": 0.4}),
    "in_tunnel": (True, "mix", {"modes": ["tunnel4", "tunnel6"], "gmac": 0, "natt": 0, "esn": 0}),
    "in_all": (True, "mix", {"modes": list(MODES), "gmac": 0.3, "natt": 0.4, "esn": 0.4}),
    "in_lengths": (True, "lengths", {"modes": list(MODES), "gmac": 0.3, "natt": 0.4, "esn": 0.4}),
    "in_jumbo": (True, "jumbo", {"modes": list(MODES), "gmac": 0.3, "natt": 0.4, "esn": 0.4}),
    # Transport over IPv6 with UDP encapsulation behind a routing header
    "out_routes": (False, "mix", {"modes": ["transport"], "gmac": 0.3, "natt": 1, "esn": 0.4,
                                  "routes": True}),
    "out_small": (False, "small", {"modes": list(MODES), "gmac": 0.3, "natt": 0.4, "esn": 0.4}),
    "in_small": (True, "small", {"modes": list(MODES), "gmac": 0.3, "natt": 0.4, "esn": 0.4}),
    "in_errors": (True, "mix", {"modes": list(MODES), "gmac": 0.3, "natt": 0.4, "esn": 0.4}),
    # ChaCha20-Poly1305 mixed with AES-GCM and GMAC
    "out_chacha": (False, "mix", {"modes": list(MODES), "gmac": 0.2, "natt": 0.4, "esn": 0.4,
                                  "chacha": 0.5}),
    "in_chacha": (True, "mix", {"modes": list(MODES), "gmac": 0.2, "natt": 0.4, "esn": 0.4,
                                "chacha": 0.5}),
    "out_chacha_lengths": (False, "lengths", {"modes": list(MODES), "gmac": 0.2, "natt": 0.4,
                                              "esn": 0.4, "chacha": 0.6}),
    "in_chacha_lengths": (True, "lengths", {"modes": list(MODES), "gmac": 0.2, "natt": 0.4,
                                            "esn": 0.4, "chacha": 0.6}),
    "out_chacha_jumbo": (False, "jumbo", {"modes": list(MODES), "gmac": 0, "natt": 0.4, "esn": 0.4,
                                          "chacha": 0.5}),
    "in_chacha_jumbo": (True, "jumbo", {"modes": list(MODES), "gmac": 0, "natt": 0.4, "esn": 0.4,
                                        "chacha": 0.5}),
    "out_chacha_small": (False, "small", {"modes": list(MODES), "gmac": 0.2, "natt": 0.4,
                                          "esn": 0.4, "chacha": 0.5}),
    "in_chacha_errors": (True, "mix", {"modes": list(MODES), "gmac": 0.2, "natt": 0.4, "esn": 0.4,
                                       "chacha": 0.6}),
}


def sizes(rng, shape):
    if shape == "jumbo":
        return [9216 - 18 - 100 - rng.randrange(0, 16) for _ in range(4)]
    if shape == "small":
        return [rng.randrange(60, 200) for _ in range(60)]
    if shape == "lengths":
        # Payloads ending 0 to 15 bytes past a block boundary
        return [64 + 16 * rng.randrange(0, 8) + tail for tail in range(16)] * 2
    return [rng.randrange(60, 1500) for _ in range(40)]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    inbound, shape, features = SCENARIOS[args.scenario]
    rng = random.Random(args.seed)
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    lines = []
    for index, size in enumerate(sizes(rng, shape)):
        fault = None
        if args.scenario in ("in_errors", "in_chacha_errors"):
            fault = rng.choice(("icv", "pad", "next", None))
        # Alternate the suites of the few jumbo frames, so that both always meet
        chacha = index % 2 == 0 if shape == "jumbo" and "chacha" in features else None
        lines += make_case(rng, features, size, inbound, fault, chacha)
    lines.append("E")
    # Write beside the target and rename, so that runs sharing a file never read it half written
    part = "%s.%d.part" % (args.out, os.getpid())
    with open(part, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    os.replace(part, args.out)
    print("gen_packets: wrote %d packets to %s" % (sum(line.startswith("P") for line in lines),
                                                   args.out))


if __name__ == "__main__":
    main()
