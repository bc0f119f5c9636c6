#!/usr/bin/env python3
"""ChaCha20 block vectors for the generator testbench."""

import argparse
import os
import random
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms

BLOCK_BYTES = 64
KEY_BYTES = 32
NONCE_BYTES = 12
COUNTER_LIMIT = 1 << 32

# Highest block counter of an ESP packet of the largest frame, with room to spare
ESP_COUNTER_MAX = 600

FIXTURES = "dv/tests/fixtures"
BLOCK_FUNCTION = "rfc8439_block_function.txt"
ENCRYPTION = "rfc8439_encryption.txt"
ONE_TIME_KEY = "rfc8439_one_time_key.txt"


def keystream(key, nonce, counter, length=BLOCK_BYTES):
    """The cryptography package takes the 32-bit counter, little-endian, ahead of the nonce."""
    nonce_block = counter.to_bytes(4, "little") + nonce
    encryptor = Cipher(algorithms.ChaCha20(key, nonce_block), mode=None).encryptor()
    return encryptor.update(bytes(length)) + encryptor.finalize()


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


def hex_field(text):
    return bytes.fromhex(text.replace(":", " "))


def fixture_blocks():
    """Requests and expected blocks of the three examples, as typed in, after holding each one to
    the cryptography package, so that a typing slip fails the test instead of passing it."""
    blocks = []

    example = read_fixture(BLOCK_FUNCTION)
    key, nonce = hex_field(example["key"]), hex_field(example["nonce"])
    counter = int(example["counter"])
    blocks.append((key, nonce, counter, example["block"], "block function"))

    example = read_fixture(ENCRYPTION)
    key, nonce = hex_field(example["key"]), hex_field(example["nonce"])
    counter = int(example["counter"])
    plaintext = example["plaintext"].encode()
    if len(plaintext) != len(example["ciphertext"]):
        sys.exit("gen_chacha_vectors: %s: plaintext and ciphertext lengths differ" % ENCRYPTION)
    stream = bytes(a ^ b for a, b in zip(plaintext, example["ciphertext"]))
    for offset in range(0, len(stream), BLOCK_BYTES):
        index = offset // BLOCK_BYTES
        blocks.append((key, nonce, counter + index, stream[offset:offset + BLOCK_BYTES],
                       "encryption block %d" % index))

    example = read_fixture(ONE_TIME_KEY)
    key, nonce = hex_field(example["key"]), hex_field(example["nonce"])
    counter = int(example["counter"])
    blocks.append((key, nonce, counter, example["one_time_key"], "one-time key"))

    for key, nonce, counter, expected, name in blocks:
        if len(key) != KEY_BYTES or len(nonce) != NONCE_BYTES or not expected:
            sys.exit("gen_chacha_vectors: fixture %s is malformed" % name)
        if keystream(key, nonce, counter, len(expected)) != expected:
            sys.exit("gen_chacha_vectors: fixture %s disagrees with cryptography" % name)
        print("gen_chacha_vectors: fixture %s (%d bytes) agrees with cryptography"
              % (name, len(expected)))
    return [(key, nonce, counter, expected) for key, nonce, counter, expected, _ in blocks]


def random_counter(rng):
    choice = rng.random()
    if choice < 0.8:
        return rng.randrange(ESP_COUNTER_MAX + 1)
    if choice < 0.9:
        return COUNTER_LIMIT - 1 - rng.randrange(4)
    return rng.randrange(COUNTER_LIMIT)


def random_blocks(rng, count):
    """Runs of consecutive counters under one key and nonce, as a job asks for them, mixed with
    single blocks at random counters."""
    blocks = []
    while len(blocks) < count:
        key, nonce = rng.randbytes(KEY_BYTES), rng.randbytes(NONCE_BYTES)
        if rng.random() < 0.5:
            first = rng.choice((0, rng.randrange(ESP_COUNTER_MAX)))
            run = rng.randrange(1, 12)
            counters = [first + i for i in range(run) if first + i <= ESP_COUNTER_MAX]
        else:
            counters = [random_counter(rng)]
        for counter in counters:
            blocks.append((key, nonce, counter, keystream(key, nonce, counter)))
    return blocks[:count]


def scenario_blocks(rng, scenario):
    if scenario == "rfc":
        fixtures = fixture_blocks()
        return fixtures + random_blocks(rng, 20) + fixtures
    if scenario == "random":
        return random_blocks(rng, 1200)
    if scenario == "reset":
        return random_blocks(rng, 600)
    sys.exit("gen_chacha_vectors: unknown scenario " + scenario)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    blocks = scenario_blocks(rng, args.scenario)

    # Give each block the bytes to check, and zero past them
    lines = []
    for key, nonce, counter, expected in blocks:
        padded = expected + bytes(BLOCK_BYTES - len(expected))
        lines.append("B %s %s %d %d %s"
                     % (key.hex(), nonce.hex(), counter, len(expected), padded.hex()))
    lines.append("E")

    # Write beside the target and rename, so that runs sharing a file never read it half written
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    part = "%s.%d.part" % (args.out, os.getpid())
    with open(part, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    os.replace(part, args.out)
    print("gen_chacha_vectors: %s: %d blocks in %s" % (args.scenario, len(blocks), args.out))


if __name__ == "__main__":
    main()
