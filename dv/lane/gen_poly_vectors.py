#!/usr/bin/env python3
"""Poly1305 vectors for the lane testbench."""

import argparse
import os
import random
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms
from cryptography.hazmat.primitives.ciphers.aead import ChaCha20Poly1305
from cryptography.hazmat.primitives.poly1305 import Poly1305

BLOCK = 16
P = (1 << 130) - 5
CLAMP = 0x0FFFFFFC0FFFFFFC0FFFFFFC0FFFFFFF
MIN_BLOCKS = 2
MAX_BLOCKS = 1026
FIXTURES = "dv/tests/fixtures"


def fail(message):
    sys.exit("gen_poly_vectors: " + message)


def clamp(r_bytes):
    return int.from_bytes(r_bytes, "little") & CLAMP


def accumulate(r, message, acc=0):
    """The accumulator after every block, as RFC 8439 section 2.5.1 computes it."""
    trace = []
    for i in range(0, len(message), BLOCK):
        n = int.from_bytes(message[i:i + BLOCK] + b"\x01", "little")
        acc = (acc + n) * r % P
        trace.append(acc)
    return trace


def finish(acc, s_bytes):
    return ((acc + int.from_bytes(s_bytes, "little")) % (1 << 128)).to_bytes(BLOCK, "little")


def poly1305(key, message):
    trace = accumulate(clamp(key[:16]), message)
    return finish(trace[-1] if trace else 0, key[16:])


def pad(data):
    return data + bytes(-len(data) % BLOCK)


def mac_data(aad, cipher):
    """The Poly1305 input of the AEAD construction, section 2.8 of RFC 8439."""
    lengths = len(aad).to_bytes(8, "little") + len(cipher).to_bytes(8, "little")
    return pad(aad) + pad(cipher) + lengths


def read_fixture(name):
    """Fields of a fixture as (name, value) pairs in file order."""
    path = os.path.join(FIXTURES, name)
    if not os.path.exists(path):
        fail("fixture %s is missing" % path)
    fields = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            words = line.rstrip("\n").split(None, 1)
            fields.append((words[0], words[1] if len(words) > 1 else ""))
    return fields


def fixture_dict(fields):
    values = {}
    for name, value in fields:
        values.setdefault(name, []).append(value)
    return values


def hex_field(values, name):
    return bytes.fromhex(values[name][0])


def check_model(rng):
    """Hold the Poly1305 written here from RFC 8439 to the cryptography package."""
    for _ in range(300):
        key = rng.randbytes(32)
        message = rng.randbytes(rng.choice((rng.randrange(0, 40), rng.randrange(0, 400))))
        if poly1305(key, message) != Poly1305.generate_tag(key, message):
            fail("Poly1305 model disagrees with cryptography for %s / %s" % (key.hex(), message.hex()))
    print("gen_poly_vectors: Poly1305 model agrees with cryptography on 300 messages")


def rfc_example():
    """Section 2.5.2 as typed in, checked against the model and cryptography."""
    values = fixture_dict(read_fixture("rfc8439_poly1305.txt"))
    key = hex_field(values, "key")
    message = values["message"][0].encode()
    tag = hex_field(values, "tag")
    if clamp(key[:16]) != int(values["clamped_r"][0], 16):
        fail("section 2.5.2 clamped r disagrees with the fixture")
    trace = accumulate(clamp(key[:16]), message)
    for entry in values["accumulator"]:
        index, figure = entry.split()
        if trace[int(index) - 1] != int(figure, 16):
            fail("section 2.5.2 accumulator %s disagrees with the fixture" % index)
    if poly1305(key, message) != tag or Poly1305.generate_tag(key, message) != tag:
        fail("section 2.5.2 tag disagrees with the fixture")

    # The port takes whole blocks with the 2^128 bit, so the unit hashes the two whole blocks of
    # the example and its tag comes from the accumulator that the RFC gives after block 2
    accumulators = {int(e.split()[0]): int(e.split()[1], 16) for e in values["accumulator"]}
    whole = message[:2 * BLOCK]
    expected = finish(accumulators[2], key[16:])
    if Poly1305.generate_tag(key, whole) != expected:
        fail("section 2.5.2 tag over two blocks disagrees with cryptography")
    return [("rfc8439_2.5.2_two_blocks", key, whole, expected)]


def rfc_aead():
    """Section 2.8.2 as typed in: the Poly1305 input and tag of the AEAD example."""
    values = fixture_dict(read_fixture("rfc8439_poly1305_aead.txt"))
    key = hex_field(values, "key")
    nonce = hex_field(values, "nonce")
    aad = hex_field(values, "aad")
    plaintext = values["plaintext"][0].encode()
    one_time_key = hex_field(values, "one_time_key")
    tag = hex_field(values, "tag")
    sealed = ChaCha20Poly1305(key).encrypt(nonce, plaintext, aad)
    cipher = sealed[:-BLOCK]
    if not cipher.startswith(hex_field(values, "ciphertext")) or sealed[-BLOCK:] != tag:
        fail("section 2.8.2 ciphertext or tag disagrees with cryptography")
    block0 = Cipher(algorithms.ChaCha20(key, bytes(4) + nonce), None).encryptor().update(bytes(64))
    if block0[:32] != one_time_key:
        fail("section 2.8.2 one-time key disagrees with the ChaCha20 keystream")
    data = mac_data(aad, cipher)
    if poly1305(one_time_key, data) != tag:
        fail("section 2.8.2 tag disagrees with the Poly1305 model")
    return [("rfc8439_2.8.2_aead", one_time_key, data, tag)]


def rfc_edges():
    """Appendix A.3 vectors of whole blocks, which carry into and past p."""
    jobs = []
    record = {}
    for name, value in read_fixture("rfc8439_poly1305_edges.txt") + [("vector", "")]:
        if name == "vector" and record:
            key = bytes.fromhex(record["key"])
            message = bytes.fromhex(record["message"])
            tag = bytes.fromhex(record["tag"])
            if poly1305(key, message) != tag or Poly1305.generate_tag(key, message) != tag:
                fail("appendix A.3 vector %s disagrees with the fixture" % record["vector"])
            jobs.append(("rfc8439_a.3_vector_" + record["vector"], key, message, tag))
            record = {}
        record[name] = value
    return jobs


def targeted_job(rng, blocks, target, s_bytes=None):
    """A random key and message whose last block is solved so that the hash before s is target."""
    while True:
        key = rng.randbytes(16) + (s_bytes if s_bytes is not None else rng.randbytes(16))
        r = clamp(key[:16])
        if r == 0:
            continue
        head = rng.randbytes(BLOCK * (blocks - 1))
        trace = accumulate(r, head)
        acc = trace[-1] if trace else 0
        last = (target * pow(r, -1, P) - acc) % P - (1 << 128)
        if 0 <= last < (1 << 128):
            return key, head + last.to_bytes(BLOCK, "little")


def random_jobs(rng, count, largest):
    jobs = []
    all_ones = b"\xff" * BLOCK
    for index in range(count):
        choice = rng.random()
        if choice < 0.45:
            blocks = rng.randrange(MIN_BLOCKS, 10)
        elif choice < 0.8:
            blocks = rng.randrange(10, 70)
        else:
            blocks = rng.randrange(70, largest + 1)
        kind = rng.random()
        if kind < 0.1:
            # Largest clamped r, s and blocks, which drive every limb to its bound
            key = b"\xff" * 32
            message = all_ones * blocks
            label = "all_ones"
        elif kind < 0.3:
            target = rng.choice((0, 1, 4, 5, P - 1, P - 5, P - 6, (1 << 128) - 1, 1 << 128,
                                 (1 << 129) + 7))
            s_bytes = rng.choice((None, bytes(BLOCK), b"\xff" * BLOCK))
            key, message = targeted_job(rng, blocks, target, s_bytes)
            label = "hash_%x" % target
        else:
            key = rng.randbytes(32)
            message = rng.randbytes(BLOCK * blocks)
            label = "random"
        jobs.append(("%s_%d" % (label, index), key, message, None))
    return jobs


def scenario_jobs(rng, scenario):
    if scenario == "rfc":
        jobs = rfc_example() + rfc_aead() + rfc_edges()
        return jobs + jobs
    if scenario == "random":
        fixed = [("random_min", rng.randbytes(32), rng.randbytes(BLOCK * MIN_BLOCKS), None),
                 ("random_max", rng.randbytes(32), rng.randbytes(BLOCK * MAX_BLOCKS), None)]
        return fixed + random_jobs(rng, 80, MAX_BLOCKS)
    if scenario == "hold":
        # Short jobs, so that the tags of many jobs wait while the sink holds them back
        return [("hold_%d" % index, rng.randbytes(32),
                 rng.randbytes(BLOCK * rng.randrange(MIN_BLOCKS, 7)), None) for index in range(200)]
    if scenario == "reset":
        return random_jobs(rng, 60, 120)
    if scenario == "stream":
        # Phases that the testbench times: long jobs, jobs of the five blocks of a 64-byte frame,
        # and the shortest jobs
        phases = [("long", 40, lambda: rng.randrange(8, 41)), ("frame", 80, lambda: 5),
                  ("short", 40, lambda: rng.randrange(MIN_BLOCKS, 5))]
        jobs = []
        for name, count, size in phases:
            for index in range(count):
                blocks = size()
                jobs.append(("%s_%d" % (name, index), rng.randbytes(32), rng.randbytes(BLOCK * blocks),
                             None))
        return jobs
    return fail("unknown scenario " + scenario)


def write_vectors(jobs, path):
    lines = []
    for label, key, message, tag in jobs:
        blocks = len(message) // BLOCK
        if len(message) % BLOCK or not MIN_BLOCKS <= blocks <= MAX_BLOCKS:
            fail("job %s has %d bytes" % (label, len(message)))
        expected = poly1305(key, message)
        if expected != Poly1305.generate_tag(key, message):
            fail("job %s: the model disagrees with cryptography" % label)
        if tag is not None and tag != expected:
            fail("job %s: the model disagrees with the fixture" % label)
        lines.append("J %s %d %s %s" % (key.hex(), blocks, expected.hex(), label))
        lines += ["B " + message[i:i + BLOCK].hex() for i in range(0, len(message), BLOCK)]
    lines.append("E")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    check_model(rng)
    jobs = scenario_jobs(rng, args.scenario)
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    # Write beside the target and rename, so that runs sharing a file never read it half written
    part = "%s.%d.part" % (args.out, os.getpid())
    write_vectors(jobs, part)
    os.replace(part, args.out)
    blocks = sum(len(job[2]) // BLOCK for job in jobs)
    print("gen_poly_vectors: %s: %d jobs, %d blocks in %s" % (args.scenario, len(jobs), blocks,
                                                               args.out))


if __name__ == "__main__":
    main()
