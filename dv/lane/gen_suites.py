#!/usr/bin/env python3
"""AES-GCM and ChaCha20-Poly1305 vectors for the lane core testbench."""

import argparse
import os
import random
import sys

from cryptography.hazmat.primitives import poly1305
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms
from cryptography.hazmat.primitives.ciphers.aead import AESGCM, ChaCha20Poly1305

from gen_vectors import h_powers, hex_block, key_schedule

BLOCK = 16
CHACHA_BLOCK = 64
AES = 0
CHACHA = 1
AES_KEYS = 4
CHACHA_KEYS = 4
P1305 = (1 << 130) - 5


def chacha_keystream(key, nonce, counter, length):
    """Raw ChaCha20 keystream from the cryptography package, counter first as RFC 8439 says."""
    cipher = Cipher(algorithms.ChaCha20(key, counter.to_bytes(4, "little") + nonce), mode=None)
    return cipher.encryptor().update(bytes(length))


def poly1305_tag(key, message):
    """Poly1305 written from RFC 8439 section 2.5."""
    r = int.from_bytes(key[:16], "little") & 0x0FFFFFFC0FFFFFFC0FFFFFFC0FFFFFFF
    s = int.from_bytes(key[16:32], "little")
    accumulator = 0
    for i in range(0, len(message), BLOCK):
        chunk = message[i:i + BLOCK] + b"\x01"
        accumulator = (accumulator + int.from_bytes(chunk, "little")) * r % P1305
    return ((accumulator + s) % (1 << 128)).to_bytes(BLOCK, "little")


def pad16(data):
    return data + bytes(-len(data) % BLOCK)


def chacha_seal(key, nonce, aad, text):
    """RFC 8439 section 2.8 from the pieces: block 0 gives the one-time key, text from counter 1."""
    one_time = chacha_keystream(key, nonce, 0, 32)
    cipher = bytes(a ^ b for a, b in zip(text, chacha_keystream(key, nonce, 1, len(text))))
    lengths = len(aad).to_bytes(8, "little") + len(cipher).to_bytes(8, "little")
    return cipher, poly1305_tag(one_time, pad16(aad) + pad16(cipher) + lengths)


def self_check(rng):
    """Hold the RFC 8439 construction written here to the cryptography package."""
    for _ in range(8):
        key = rng.randbytes(32)
        message = rng.randbytes(rng.randrange(0, 100))
        if poly1305_tag(key, message) != poly1305.Poly1305.generate_tag(key, message):
            sys.exit("gen_suites: Poly1305 disagrees with cryptography")
        nonce = rng.randbytes(12)
        aad = rng.randbytes(rng.choice((0, 8, 12, 16)))
        text = rng.randbytes(rng.randrange(0, 300))
        cipher, tag = chacha_seal(key, nonce, aad, text)
        if cipher + tag != ChaCha20Poly1305(key).encrypt(nonce, text, aad):
            sys.exit("gen_suites: ChaCha20-Poly1305 construction disagrees with cryptography")


def aes_key_line(index, key):
    words = [rk.hex() for rk in key_schedule(key)] + ["%032x" % p for p in h_powers(key)]
    return "A %d %d %s" % (index, int(len(key) == 32), " ".join(words))


def job_lines(rng, aes_keys, chacha_keys, job):
    suite, key_index, gmac, text_bytes, aad_bytes = job
    encrypt = 1 if gmac else rng.randrange(2)
    nonce = rng.randbytes(12)
    aad = rng.randbytes(aad_bytes)
    data = rng.randbytes(text_bytes)
    if suite == CHACHA:
        key = chacha_keys[key_index]
        sealed = ChaCha20Poly1305(key).encrypt(nonce, data, aad)
        cipher, tag = sealed[:-BLOCK], sealed[-BLOCK:]
        if (cipher, tag) != chacha_seal(key, nonce, aad, data):
            sys.exit("gen_suites: ChaCha20-Poly1305 construction disagrees with cryptography")
        data_in, data_out = (data, cipher) if encrypt else (cipher, data)
    elif gmac:
        tag = AESGCM(aes_keys[key_index]).encrypt(nonce, b"", aad + data)
        data_in = data_out = data
    else:
        sealed = AESGCM(aes_keys[key_index]).encrypt(nonce, data, aad)
        cipher, tag = sealed[:-BLOCK], sealed[-BLOCK:]
        data_in, data_out = (data, cipher) if encrypt else (cipher, data)
    lines = ["J %d %d %d %d %s %d %s %d %s" % (suite, key_index, encrypt, int(gmac), nonce.hex(),
                                              aad_bytes, hex_block(aad), text_bytes, tag.hex())]
    for i in range(0, text_bytes, BLOCK):
        lines.append("B %s %s" % (hex_block(data_in[i:i + BLOCK]), hex_block(data_out[i:i + BLOCK])))
    return lines


def random_job(rng, suite, text_bytes):
    esp_aad = rng.choice((8, 12))
    if suite == CHACHA:
        return (CHACHA, rng.randrange(CHACHA_KEYS), False, text_bytes, esp_aad)
    gmac = rng.random() < 0.2
    return (AES, rng.randrange(AES_KEYS), gmac, text_bytes,
            rng.choice((esp_aad, 0, 16, rng.randrange(17))))


def random_size(rng):
    return rng.choice((rng.randrange(0, 48), rng.randrange(0, 300), rng.randrange(0, 1600)))


def scenario_jobs(rng, scenario):
    """Jobs of one scenario as (suite, key, gmac, text bytes, aad bytes)."""
    if scenario == "orders":
        # Pairs in both orders, then runs of each suite of growing length
        jobs = []
        for first, second in ((AES, CHACHA), (CHACHA, AES)) * 20:
            jobs += [random_job(rng, first, random_size(rng)), random_job(rng, second, random_size(rng))]
        for run in (1, 2, 3, 5, 8):
            for suite in (AES, CHACHA, CHACHA, AES):
                jobs += [random_job(rng, suite, random_size(rng)) for _ in range(run)]
        return jobs
    if scenario == "lengths":
        # ChaCha20 text ends 0 to 63 bytes past a 64-byte block, AES 0 to 15 past a 16-byte one
        jobs = []
        for blocks in (0, 1, 2, 4):
            for extra in range(CHACHA_BLOCK):
                jobs.append(random_job(rng, CHACHA, CHACHA_BLOCK * blocks + extra))
                if extra < BLOCK:
                    jobs.append(random_job(rng, AES, BLOCK * blocks + extra))
        return jobs
    if scenario == "jumbo":
        return [random_job(rng, suite, 9216) for suite in (CHACHA, AES, CHACHA, CHACHA, AES)] + \
            [random_job(rng, CHACHA, 100), random_job(rng, AES, 9216)]
    if scenario == "burst":
        # Runs of one suite with no gaps, for the throughput check
        jobs = [random_job(rng, AES, rng.randrange(1, 200)) for _ in range(60)]
        jobs += [random_job(rng, CHACHA, rng.randrange(1, 200)) for _ in range(60)]
        jobs += [random_job(rng, AES, rng.randrange(1, 200)) for _ in range(30)]
        jobs += [random_job(rng, CHACHA, rng.randrange(1, 200)) for _ in range(30)]
        return jobs
    if scenario in ("random", "reset"):
        count = 300 if scenario == "random" else 160
        return [random_job(rng, rng.randrange(2), random_size(rng)) for _ in range(count)]
    sys.exit("gen_suites: unknown scenario " + scenario)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    self_check(rng)
    aes_keys = [rng.randbytes(16 if i % 2 == 0 else 32) for i in range(AES_KEYS)]
    chacha_keys = [rng.randbytes(32) for _ in range(CHACHA_KEYS)]
    jobs = scenario_jobs(rng, args.scenario)
    lines = [aes_key_line(i, k) for i, k in enumerate(aes_keys)]
    lines += ["C %d %s" % (i, k.hex()) for i, k in enumerate(chacha_keys)]
    for job in jobs:
        lines += job_lines(rng, aes_keys, chacha_keys, job)
    lines.append("E")

    # Write beside the target and rename, so that runs sharing a file never read it half written
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    part = "%s.%d.part" % (args.out, os.getpid())
    with open(part, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    os.replace(part, args.out)
    chacha = sum(job[0] == CHACHA for job in jobs)
    print("gen_suites: %s: %d AES-GCM and %d ChaCha20-Poly1305 jobs in %s" %
          (args.scenario, len(jobs) - chacha, chacha, args.out))


if __name__ == "__main__":
    main()
