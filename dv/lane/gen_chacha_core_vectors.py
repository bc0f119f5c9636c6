#!/usr/bin/env python3
"""ChaCha20-Poly1305 job vectors for the lane suite core testbench."""

import argparse
import os
import random
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms
from cryptography.hazmat.primitives.ciphers.aead import ChaCha20Poly1305

try:
    from cryptography.hazmat.primitives import poly1305 as package_poly1305
except ImportError:
    package_poly1305 = None

BLOCK = 16
ROW = 64
KEY_BYTES = 32
NONCE_BYTES = 12
JUMBO = 9216
ESP_AAD = (8, 12)
P1305 = (1 << 130) - 5

FIXTURES = "dv/tests/fixtures"
AEAD_FIXTURE = "rfc8439_aead.txt"


def keystream(key, nonce, counter, length):
    """The cryptography package takes the 32-bit counter, little-endian, ahead of the nonce."""
    nonce_block = counter.to_bytes(4, "little") + nonce
    encryptor = Cipher(algorithms.ChaCha20(key, nonce_block), mode=None).encryptor()
    return encryptor.update(bytes(length)) + encryptor.finalize()


def poly1305(key, message):
    """Poly1305 as RFC 8439 section 2.5.1 writes it."""
    r = int.from_bytes(key[:16], "little") & 0x0FFFFFFC0FFFFFFC0FFFFFFC0FFFFFFF
    s = int.from_bytes(key[16:32], "little")
    accumulator = 0
    for i in range(0, len(message), BLOCK):
        chunk = message[i:i + BLOCK] + b"\x01"
        accumulator = (accumulator + int.from_bytes(chunk, "little")) * r % P1305
    return ((accumulator + s) % (1 << 128)).to_bytes(BLOCK, "little")


def pad16(data):
    return data + bytes(-len(data) % BLOCK)


def aead_by_parts(key, nonce, plaintext, aad):
    """The construction of RFC 8439 section 2.8 from the raw keystream and the Poly1305 above."""
    one_time_key = keystream(key, nonce, 0, ROW)[:KEY_BYTES]
    stream = keystream(key, nonce, 1, len(plaintext))
    cipher = bytes(a ^ b for a, b in zip(plaintext, stream))
    lengths = len(aad).to_bytes(8, "little") + len(cipher).to_bytes(8, "little")
    return cipher, poly1305(one_time_key, pad16(aad) + pad16(cipher) + lengths)


def read_fixture(name):
    """Fields of a typed-in example: one line each, or the hex rows below a field name."""
    fields = {}
    field = None
    with open(os.path.join(FIXTURES, name)) as handle:
        for line in handle:
            line = line.split("#", 1)[0].rstrip()
            if not line:
                continue
            words = line.split(None, 1)
            if words[0].isdigit() and field is not None:
                fields[field] += bytes.fromhex(words[1])
            elif len(words) == 1:
                field = words[0]
                fields[field] = b""
            else:
                field = None
                fields[words[0]] = words[1]
    return fields


def fixture_job():
    """The AEAD example as typed in, held to the cryptography package first, so that a typing
    slip fails the test instead of passing it."""
    fields = read_fixture(AEAD_FIXTURE)
    key = bytes.fromhex(fields["key"])
    nonce = bytes.fromhex(fields["nonce"])
    aad = bytes.fromhex(fields["aad"])
    plaintext = fields["plaintext"].encode()
    cipher = fields["ciphertext"]
    tag = bytes.fromhex(fields["tag"])
    if ChaCha20Poly1305(key).encrypt(nonce, plaintext, aad) != cipher + tag:
        sys.exit("gen_chacha_core_vectors: the AEAD fixture disagrees with cryptography")
    return key, nonce, aad, plaintext, cipher, tag


def self_check(rng):
    """Hold the Poly1305 and the construction written here to the cryptography package before
    any vector is written."""
    for _ in range(20):
        key = rng.randbytes(KEY_BYTES)
        message = rng.randbytes(rng.randrange(0, 200))
        if package_poly1305 is not None:
            if poly1305(key, message) != package_poly1305.Poly1305.generate_tag(key, message):
                sys.exit("gen_chacha_core_vectors: Poly1305 disagrees with cryptography")
        nonce = rng.randbytes(NONCE_BYTES)
        aad = rng.randbytes(rng.choice(ESP_AAD))
        plaintext = rng.randbytes(rng.randrange(0, 300))
        cipher, tag = aead_by_parts(key, nonce, plaintext, aad)
        if ChaCha20Poly1305(key).encrypt(nonce, plaintext, aad) != cipher + tag:
            sys.exit("gen_chacha_core_vectors: the construction disagrees with cryptography")
    key, nonce, aad, plaintext, cipher, tag = fixture_job()
    if aead_by_parts(key, nonce, plaintext, aad) != (cipher, tag):
        sys.exit("gen_chacha_core_vectors: the construction disagrees with the AEAD fixture")


def hex_block(data):
    return (data + bytes(BLOCK - len(data))).hex()


def job_lines(key, nonce, aad, plaintext, encrypt):
    """Encrypt: the plaintext goes in and the ciphertext comes out. Decrypt: the ciphertext of
    that plaintext goes in, the plaintext comes out, and the tag is the one the ciphertext has."""
    sealed = ChaCha20Poly1305(key).encrypt(nonce, plaintext, aad)
    cipher, tag = sealed[:-BLOCK], sealed[-BLOCK:]
    data_in, data_out = (plaintext, cipher) if encrypt else (cipher, plaintext)
    lines = ["J %d %s %d %s %d %s %s" % (int(encrypt), nonce.hex(), len(aad), hex_block(aad),
                                         len(plaintext), key.hex(), tag.hex())]
    for i in range(0, len(plaintext), BLOCK):
        lines.append("B %s %s" % (hex_block(data_in[i:i + BLOCK]), hex_block(data_out[i:i + BLOCK])))
    return lines


def esp_nonce(rng, salt):
    return salt + rng.randbytes(8)


def esp_aad(rng, aad_bytes):
    return rng.randbytes(aad_bytes)


def scenario_lengths(rng, scenario):
    """Text lengths of one job each, in order."""
    if scenario == "lengths":
        return [ROW * rows + extra for rows in (0, 1, 2) for extra in range(ROW)]
    if scenario == "jumbo":
        return [JUMBO, JUMBO, 100, JUMBO, 0, JUMBO]
    if scenario == "burst":
        # Two to four blocks each, so the generator keeps pace at one block a cycle
        return [rng.randrange(17, 65) for _ in range(300)] + [0, 0, 0] + \
            [rng.randrange(17, 65) for _ in range(100)]
    if scenario in ("random", "reset"):
        count = 300 if scenario == "random" else 150
        return [rng.choice((0, rng.randrange(0, 64), rng.randrange(0, 400), rng.randrange(0, 2000)))
                for _ in range(count)]
    sys.exit("gen_chacha_core_vectors: unknown scenario " + scenario)


def write_vectors(rng, scenario, path):
    keys = [rng.randbytes(KEY_BYTES) for _ in range(4)]
    salts = [rng.randbytes(4) for _ in keys]
    lines = []
    jobs = 0
    if scenario == "lengths":
        key, nonce, aad, plaintext, _, _ = fixture_job()
        lines += job_lines(key, nonce, aad, plaintext, True)
        lines += job_lines(key, nonce, aad, plaintext, False)
        jobs += 2
    for text_bytes in scenario_lengths(rng, scenario):
        index = rng.randrange(len(keys))
        lines += job_lines(keys[index], esp_nonce(rng, salts[index]),
                           esp_aad(rng, rng.choice(ESP_AAD)), rng.randbytes(text_bytes),
                           rng.randrange(2) == 1)
        jobs += 1
    lines.append("E")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    self_check(rng)
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    # Write beside the target and rename, so that runs sharing a file never read it half written
    part = "%s.%d.part" % (args.out, os.getpid())
    jobs = write_vectors(rng, args.scenario, part)
    os.replace(part, args.out)
    print("gen_chacha_core_vectors: %s: %d jobs in %s" % (args.scenario, jobs, args.out))


if __name__ == "__main__":
    main()
