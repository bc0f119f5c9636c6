#!/usr/bin/env python3
"""AES-GCM vectors for the lane testbenches."""

import argparse
import os
import random
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

BLOCK = 16
ROUND_KEYS = 15
H_POWERS = 4


def gf256_multiply(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        a <<= 1
        if a & 0x100:
            a ^= 0x11B
        b >>= 1
    return product


def make_sbox():
    inverse = [0] * 256
    for x in range(1, 256):
        for y in range(1, 256):
            if gf256_multiply(x, y) == 1:
                inverse[x] = y
                break
    table = []
    for x in range(256):
        b = inverse[x]
        s = b
        for i in range(1, 5):
            s ^= ((b << i) | (b >> (8 - i))) & 0xFF
        table.append(s ^ 0x63)
    return table


SBOX = make_sbox()


def key_schedule(key):
    """Round keys as 16-byte strings, padded with zero keys to fifteen."""
    nk = len(key) // 4
    rounds = nk + 6
    words = [list(key[4 * i:4 * i + 4]) for i in range(nk)]
    rcon = 1
    for i in range(nk, 4 * (rounds + 1)):
        temp = list(words[i - 1])
        if i % nk == 0:
            temp = temp[1:] + temp[:1]
            temp = [SBOX[b] for b in temp]
            temp[0] ^= rcon
            rcon = gf256_multiply(rcon, 2)
        elif nk > 6 and i % nk == 4:
            temp = [SBOX[b] for b in temp]
        words.append([a ^ b for a, b in zip(words[i - nk], temp)])
    keys = [bytes(sum(words[4 * r:4 * r + 4], [])) for r in range(rounds + 1)]
    return keys + [bytes(BLOCK)] * (ROUND_KEYS - len(keys))


def aes_encrypt(round_keys, rounds, block):
    state = [a ^ b for a, b in zip(block, round_keys[0])]
    for r in range(1, rounds + 1):
        state = [SBOX[b] for b in state]
        state = [state[(i % 4) + 4 * (((i // 4) + (i % 4)) % 4)] for i in range(BLOCK)]
        if r != rounds:
            mixed = []
            for c in range(4):
                col = state[4 * c:4 * c + 4]
                for row in range(4):
                    mixed.append(gf256_multiply(col[row], 2) ^ gf256_multiply(col[(row + 1) % 4], 3)
                                 ^ col[(row + 2) % 4] ^ col[(row + 3) % 4])
            state = mixed
        state = [a ^ b for a, b in zip(state, round_keys[r])]
    return bytes(state)


def gf128_multiply(x, y):
    """Algorithm 1 of SP 800-38D on 128-bit integers, first block bit as the MSB."""
    r = 0xE1 << 120
    z = 0
    v = y
    for i in range(127, -1, -1):
        if (x >> i) & 1:
            z ^= v
        v = (v >> 1) ^ r if v & 1 else v >> 1
    return z


def ghash(h, data):
    y = 0
    for i in range(0, len(data), BLOCK):
        y = gf128_multiply(y ^ int.from_bytes(data[i:i + BLOCK], "big"), h)
    return y


def pad(data):
    return data + bytes(-len(data) % BLOCK)


def ecb_encrypt(key, block):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(block) + encryptor.finalize()


def h_powers(key):
    h = int.from_bytes(ecb_encrypt(key, bytes(BLOCK)), "big")
    powers = [h]
    for _ in range(H_POWERS - 1):
        powers.append(gf128_multiply(powers[-1], h))
    return powers


def self_check(rng):
    """Hold the key schedule, cipher and GHASH written here from FIPS-197 and SP 800-38D to
    the cryptography package before any vector is written."""
    for size in (16, 32):
        for _ in range(4):
            key = rng.randbytes(size)
            block = rng.randbytes(BLOCK)
            if aes_encrypt(key_schedule(key), size // 4 + 6, block) != ecb_encrypt(key, block):
                sys.exit("gen_vectors: key schedule disagrees with cryptography")
            nonce = rng.randbytes(12)
            aad = rng.randbytes(rng.randrange(0, 20))
            text = rng.randbytes(rng.randrange(0, 70))
            sealed = AESGCM(key).encrypt(nonce, text, aad)
            cipher, tag = sealed[:-BLOCK], sealed[-BLOCK:]
            h = h_powers(key)[0]
            lengths = (8 * len(aad)).to_bytes(8, "big") + (8 * len(cipher)).to_bytes(8, "big")
            s = ghash(h, pad(aad) + pad(cipher) + lengths)
            mask = int.from_bytes(ecb_encrypt(key, nonce + (1).to_bytes(4, "big")), "big")
            if (s ^ mask).to_bytes(BLOCK, "big") != tag:
                sys.exit("gen_vectors: GHASH disagrees with cryptography")


def hex_block(data):
    return pad(data).hex() if data else "0" * 2 * BLOCK


def key_line(index, key):
    words = [rk.hex() for rk in key_schedule(key)]
    words += ["%032x" % p for p in h_powers(key)]
    return "K %d %d %s" % (index, int(len(key) == 32), " ".join(words))


def job_lines(rng, keys, key_index, gmac, text_bytes, aad_bytes):
    key = keys[key_index]
    encrypt = rng.randrange(2) if not gmac else 1
    nonce = rng.randbytes(12)
    aad = rng.randbytes(aad_bytes)
    data = rng.randbytes(text_bytes)
    if gmac:
        tag = AESGCM(key).encrypt(nonce, b"", aad + data)
        data_in = data_out = data
    else:
        sealed = AESGCM(key).encrypt(nonce, data, aad)
        cipher, tag = sealed[:-BLOCK], sealed[-BLOCK:]
        data_in, data_out = (data, cipher) if encrypt else (cipher, data)
    lines = ["J %d %d %d %s %d %s %d %s" % (key_index, encrypt, int(gmac), nonce.hex(), aad_bytes,
                                           hex_block(aad), text_bytes, tag.hex())]
    for i in range(0, text_bytes, BLOCK):
        block_in, block_out = data_in[i:i + BLOCK], data_out[i:i + BLOCK]
        lines.append("B %s %s" % (hex_block(block_in), hex_block(block_out)))
    return lines


def make_keys(rng, count):
    return [rng.randbytes(16 if i % 2 == 0 else 32) for i in range(count)]


def lengths_sweep():
    return [BLOCK * blocks + extra for blocks in (0, 1, 2, 3, 4, 5, 8) for extra in range(BLOCK)]


def scenario_jobs(rng, scenario):
    """(key count, list of (key, gmac, text bytes, aad bytes)) for one scenario."""
    esp_aad = (8, 12)
    if scenario in ("lengths", "gmac"):
        gmac = scenario == "gmac"
        jobs = [(rng.randrange(4), gmac, n, rng.choice((0, 8, 12, 16, rng.randrange(17))))
                for n in lengths_sweep()]
        return 4, jobs
    if scenario == "jumbo":
        jobs = [(0, False, 9216, 8), (1, False, 9216, 12), (2, True, 9216, 8), (3, False, 9216, 8),
                (1, False, 100, 8)]
        return 4, jobs
    if scenario == "burst":
        # Keys 0 to 3 stay in slots 0 to 3, so every job changes slot and nothing reloads
        jobs = [(i % 4, False, rng.randrange(1, 65), rng.choice(esp_aad)) for i in range(200)]
        jobs += [(i % 4, True, rng.randrange(1, 65), rng.choice(esp_aad)) for i in range(200)]
        jobs += [(i % 4, False, 16 * rng.randrange(1, 5), rng.choice(esp_aad)) for i in range(100)]
        return 4, jobs
    if scenario in ("random", "reset"):
        count = 300 if scenario == "random" else 150
        jobs = []
        for _ in range(count):
            size = rng.choice((rng.randrange(0, 48), rng.randrange(0, 300), rng.randrange(0, 2000)))
            jobs.append((rng.randrange(6), rng.random() < 0.25, size,
                         rng.choice((0, 8, 12, 16, rng.randrange(17)))))
        return 6, jobs
    sys.exit("gen_vectors: unknown scenario " + scenario)


def write_core_vectors(rng, scenario, path):
    key_count, jobs = scenario_jobs(rng, scenario)
    keys = make_keys(rng, key_count)
    lines = [key_line(i, k) for i, k in enumerate(keys)]
    for key_index, gmac, text_bytes, aad_bytes in jobs:
        lines += job_lines(rng, keys, key_index, gmac, text_bytes, aad_bytes)
    lines.append("E")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("gen_vectors: %s: %d keys, %d jobs in %s" % (scenario, key_count, len(jobs), path))


def write_key_vectors(rng, path):
    lines = []
    for key in make_keys(rng, 16):
        wide = key + bytes(32 - len(key))
        words = [rk.hex() for rk in key_schedule(key)] + ["%032x" % p for p in h_powers(key)]
        lines.append("X %d %s %s" % (int(len(key) == 32), wide.hex(), " ".join(words)))
    lines.append("E")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("gen_vectors: keys: %d keys in %s" % (len(lines) - 1, path))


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
    if args.scenario == "keys":
        write_key_vectors(rng, part)
    else:
        write_core_vectors(rng, args.scenario, part)
    os.replace(part, args.out)


if __name__ == "__main__":
    main()
