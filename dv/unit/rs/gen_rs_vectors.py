#!/usr/bin/env python3
"""Write Reed-Solomon test vectors for the codec testbench.

Codewords come from reedsolo and are checked against galois. Both use the
primitive polynomial 0x11D, generator 2 and first consecutive root 0.
"""

import argparse
import pathlib
import random
import sys
import time

import galois
import numpy
import reedsolo

MAX_T = 16
PRIMITIVE_POLY = 0x11D


def data_words(t):
    return (255 - 2 * t) // 4


def parity_words(t):
    return (2 * t + 3) // 4


class Coder:
    """Encode with reedsolo and keep every codeword for the galois check."""

    def __init__(self):
        self.codecs = {
            t: reedsolo.RSCodec(2 * t, nsize=255, fcr=0, prim=PRIMITIVE_POLY, generator=2)
            for t in range(1, MAX_T + 1)
        }
        self.log = {t: [] for t in range(1, MAX_T + 1)}

    def encode(self, t, message):
        codeword = list(self.codecs[t].encode(bytes(message)))
        self.log[t].append((list(message), codeword))
        return codeword

    def cross_check(self):
        field = galois.GF(2**8, irreducible_poly=PRIMITIVE_POLY, primitive_element=2)
        checked = 0
        for t, entries in self.log.items():
            if not entries:
                continue
            k = 255 - 2 * t
            code = galois.ReedSolomon(255, k, field=field, c=0, systematic=True)
            # Shortened messages are full messages with leading zero symbols
            block = numpy.zeros((len(entries), k), dtype=int)
            for row, (message, _) in enumerate(entries):
                block[row, k - len(message):] = message
            encoded = numpy.array(code.encode(field(block)))
            for row, (message, codeword) in enumerate(entries):
                expected = encoded[row, k - len(message):].tolist()
                if expected != codeword:
                    print(f"galois and reedsolo disagree at t={t}, message {row}")
                    return False
            checked += len(entries)
        print(f"galois agrees with reedsolo on {checked} codewords")
        return True


def to_words(symbols):
    padded = list(symbols) + [0] * (-len(symbols) % 4)
    return [
        padded[4 * w] | padded[4 * w + 1] << 8 | padded[4 * w + 2] << 16 | padded[4 * w + 3] << 24
        for w in range(len(padded) // 4)
    ]


def corrupt(rng, codeword, t, positions, pad_hits):
    """Add errors at the given symbol positions and optionally in the padding."""
    received = list(codeword)
    for position in positions:
        received[position] ^= rng.randrange(1, 256)
    received += [0] * (-len(received) % 4)
    if t % 2 and pad_hits:
        for position in rng.sample(range(len(codeword), len(received)), pad_hits):
            received[position] ^= rng.randrange(1, 256)
    return received


class VectorFile:
    """Decoder records: t, d, kind, expected corrections, input words, data words."""

    def __init__(self, path):
        self.path = path
        self.records = []

    def add(self, t, d, kind, count, received, message):
        words = to_words(received)
        assert len(words) == d + parity_words(t)
        self.records.append((t, d, kind, count, words, to_words(message)))

    def write(self):
        with open(self.path, "w") as handle:
            handle.write(f"{len(self.records)}\n")
            for t, d, kind, count, words, expected in self.records:
                handle.write(f"{t} {d} {kind} {count}\n")
                handle.write(" ".join(f"{w:08x}" for w in words) + "\n")
                handle.write(" ".join(f"{w:08x}" for w in expected) + "\n")
        print(f"wrote {len(self.records)} codewords to {self.path.name}")


def random_codeword(rng, coder, t, d):
    message = [rng.randrange(256) for _ in range(4 * d)]
    return message, coder.encode(t, message)


def correctable(rng, coder, vectors, t, d, weight, pad_hits=None):
    message, codeword = random_codeword(rng, coder, t, d)
    positions = rng.sample(range(len(codeword)), weight)
    if pad_hits is None:
        pad_hits = rng.choice([0, 0, 1, 2])
    received = corrupt(rng, codeword, t, positions, pad_hits)
    vectors.add(t, d, 0, weight, received, message)


def build_sweep(rng, coder, path):
    vectors = VectorFile(path)
    for t in range(1, MAX_T + 1):
        for d in range(1, data_words(t) + 1):
            for weight in range(t + 1):
                correctable(rng, coder, vectors, t, d, weight)
    vectors.write()


def build_single(rng, coder, path):
    vectors = VectorFile(path)
    for t in (1, 2, 5, 8, 16):
        for d in (1, 2, 3):
            message, codeword = random_codeword(rng, coder, t, d)
            for position in range(len(codeword)):
                received = corrupt(rng, codeword, t, [position], 0)
                vectors.add(t, d, 0, 1, received, message)
            # Errors in the padding alone must be ignored
            if t % 2:
                received = corrupt(rng, codeword, t, [], 2)
                vectors.add(t, d, 0, 0, received, message)
    vectors.write()


def build_detect(rng, coder, path, total, shortened):
    vectors = VectorFile(path)
    spread = list(range(8, MAX_T + 1))
    for index in range(total):
        t = spread[index % len(spread)]
        d = rng.randint(1, data_words(t)) if shortened else data_words(t)
        message, codeword = random_codeword(rng, coder, t, d)
        weight = t + 1 + rng.randrange(4)
        positions = rng.sample(range(len(codeword)), weight)
        received = corrupt(rng, codeword, t, positions, 0)
        vectors.add(t, d, 1, weight, received, message)
    vectors.write()


def build_mixed(rng, coder, path, total):
    vectors = VectorFile(path)
    for _ in range(total):
        t = rng.randint(1, MAX_T)
        d = rng.choice([1, 2, rng.randint(1, data_words(t)), data_words(t)])
        correctable(rng, coder, vectors, t, d, rng.randint(0, t))
    vectors.write()


def build_short(rng, coder, path, total):
    vectors = VectorFile(path)
    for _ in range(total):
        t = rng.randint(1, MAX_T)
        correctable(rng, coder, vectors, t, rng.randint(1, 3), rng.randint(0, t))
    vectors.write()


def build_full_rate(rng, coder, path, total):
    vectors = VectorFile(path)
    for _ in range(total):
        t = rng.randint(1, MAX_T)
        correctable(rng, coder, vectors, t, data_words(t), rng.randint(0, t))
    vectors.write()


def build_rate(rng, coder, path, t, d, total):
    vectors = VectorFile(path)
    for _ in range(total):
        correctable(rng, coder, vectors, t, d, rng.randint(0, t))
    vectors.write()


def build_encoder(rng, coder, path):
    """Encoder records: t, d, data words, expected codeword words."""
    records = []
    for t in range(1, MAX_T + 1):
        for d in sorted({1, 2, rng.randint(3, data_words(t)), data_words(t)}):
            message, codeword = random_codeword(rng, coder, t, d)
            records.append((t, d, to_words(message), to_words(codeword)))
    with open(path, "w") as handle:
        handle.write(f"{len(records)}\n")
        for t, d, message, codeword in records:
            handle.write(f"{t} {d}\n")
            handle.write(" ".join(f"{w:08x}" for w in message) + "\n")
            handle.write(" ".join(f"{w:08x}" for w in codeword) + "\n")
    print(f"wrote {len(records)} encoder codewords to {path.name}")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--detect", type=int, default=10000)
    args = parser.parse_args(argv)
    args.out.mkdir(parents=True, exist_ok=True)

    start = time.time()
    rng = random.Random(args.seed)
    coder = Coder()
    build_encoder(rng, coder, args.out / "enc_chain.vec")
    build_single(rng, coder, args.out / "dec_single.vec")
    build_sweep(rng, coder, args.out / "dec_sweep.vec")
    build_mixed(rng, coder, args.out / "dec_mixed.vec", 400)
    build_short(rng, coder, args.out / "dec_short.vec", 300)
    build_full_rate(rng, coder, args.out / "dec_full_rate.vec", 120)
    for name, t, d in (("a", 16, 1), ("b", 8, 4), ("c", 1, 1), ("d", 4, 12)):
        build_rate(rng, coder, args.out / f"dec_rate_{name}.vec", t, d, 40)
    build_detect(rng, coder, args.out / "dec_detect.vec", args.detect, False)
    build_detect(rng, coder, args.out / "dec_detect_short.vec", 2000, True)
    if not coder.cross_check():
        return 1
    print(f"vectors done in {time.time() - start:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
