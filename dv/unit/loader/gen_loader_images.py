#!/usr/bin/env python3
"""Write OTP repair images and expected repair words for the loader testbench.

Each image is a REPAIR packet with RS at t = 16 over random repair words. RS
parity comes from reedsolo (primitive polynomial 0x11D, generator 2, first
root 0) and the CRC-32 from zlib. Errors for the OTP model to inject go to a
separate file as address and XOR mask.
"""

import argparse
import pathlib
import random
import sys
import zlib

import reedsolo

T = 16
DATA_WORDS = (255 - 2 * T) // 4
PARITY_WORDS = (2 * T + 3) // 4
PRIMITIVE_POLY = 0x11D
SYNC = 0xC5
TYPE_REPAIR = 0x3
HEADER_WORDS = 2

CODEC = reedsolo.RSCodec(2 * T, nsize=255, fcr=0, prim=PRIMITIVE_POLY, generator=2)


def crc8(bits):
    crc = 0
    for i in range(55, -1, -1):
        feedback = ((crc >> 7) & 1) ^ ((bits >> i) & 1)
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= 0x07
    return crc


def header_words(macros):
    word0 = SYNC << 24 | TYPE_REPAIR << 20 | 1 << 19 | (T - 1) << 15 | 2 * macros
    word1 = crc8((word0 << 32) >> 8)
    return [word0, word1]


def word_bytes(words):
    return b"".join(w.to_bytes(4, "little") for w in words)


def bytes_words(data):
    return [int.from_bytes(data[i:i + 4], "little") for i in range(0, len(data), 4)]


def random_repair_words(rng, macros):
    # Bits 63:62 are reserved and stay zero
    return [rng.getrandbits(62) for _ in range(macros)]


def payload_of(repair_words):
    payload = []
    for word in repair_words:
        payload += [word & 0xFFFFFFFF, word >> 32]
    return payload


def encode_body(body):
    """Cut the body into codewords and return their port words."""
    codewords = []
    for start in range(0, len(body), DATA_WORDS):
        data = body[start:start + DATA_WORDS]
        codeword = bytes_words(bytes(CODEC.encode(word_bytes(data))))
        assert codeword[:len(data)] == data
        assert len(codeword) == len(data) + PARITY_WORDS
        codewords.append(codeword)
    return codewords


def build_image(macros, payload, crc_payload=None):
    header = header_words(macros)
    crc_source = payload if crc_payload is None else crc_payload
    crc = zlib.crc32(word_bytes(header + crc_source))
    codewords = encode_body(payload + [crc])
    image = list(header)
    spans = []
    for codeword in codewords:
        spans.append((len(image), len(codeword)))
        image += codeword
    return image, spans


def symbol_errors(rng, errors, span, count, parity_only=False):
    """Add count symbol errors at distinct symbol positions of one codeword."""
    base, words = span
    first = 4 * (words - PARITY_WORDS) if parity_only else 0
    for position in rng.sample(range(first, 4 * words), count):
        address = base + position // 4
        mask = rng.randrange(1, 256) << (8 * (position % 4))
        errors[address] = errors.get(address, 0) ^ mask


def write_case(out, name, image, errors, expected):
    with open(out / f"{name}_otp.hex", "w") as handle:
        handle.writelines(f"{w:08x}\n" for w in image)
    with open(out / f"{name}_errors.txt", "w") as handle:
        handle.writelines(f"{a:03x} {m:08x}\n" for a, m in sorted(errors.items()))
    with open(out / f"{name}_words.hex", "w") as handle:
        handle.writelines(f"{w:016x}\n" for w in expected)
    bits = sum(bin(m).count("1") for m in errors.values())
    print(f"  {name}: {len(image)} OTP words, {len(errors)} words with errors ({bits} bits)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)
    print(f"Writing loader images to {args.out} with seed {args.seed}")

    # Clean images
    for macros in (8, 512):
        words = random_repair_words(rng, macros)
        image, _ = build_image(macros, payload_of(words))
        write_case(args.out, f"clean_{macros}", image, {}, words)

    # Up to t symbol errors in every codeword, exactly t in the first and last
    words = random_repair_words(rng, 512)
    image, spans = build_image(512, payload_of(words))
    errors = {}
    for index, span in enumerate(spans):
        count = T if index in (0, len(spans) - 1) else rng.randint(1, T)
        symbol_errors(rng, errors, span, count)
    write_case(args.out, "correctable_512", image, errors, words)

    # One flipped bit in each stored header word
    words = random_repair_words(rng, 8)
    image, _ = build_image(8, payload_of(words))
    errors = {0: 1 << rng.randrange(32), 1: 1 << rng.randrange(32)}
    write_case(args.out, "header_flip_8", image, errors, words)

    # More than t symbol errors in one codeword, all in its parity, so the
    # data and the CRC stay right and only the RS flag rejects the image
    words = random_repair_words(rng, 512)
    image, spans = build_image(512, payload_of(words))
    errors = {}
    symbol_errors(rng, errors, spans[7], T + 4, parity_only=True)
    write_case(args.out, "uncorrectable_512", image, errors, [0] * 512)

    # More than t symbol errors in the last codeword, the one with the CRC word
    words = random_repair_words(rng, 8)
    image, spans = build_image(8, payload_of(words))
    errors = {}
    symbol_errors(rng, errors, spans[-1], T + 2, parity_only=True)
    write_case(args.out, "uncorrectable_last_8", image, errors, [0] * 8)

    # Payload altered after the CRC was taken, RS layer clean
    words = random_repair_words(rng, 8)
    payload = payload_of(words)
    altered = list(payload)
    altered[5] ^= 1 << rng.randrange(32)
    image, _ = build_image(8, altered, crc_payload=payload)
    write_case(args.out, "crc_mismatch_8", image, {}, [0] * 8)

    # Errors for a scrub pass over the clean images: more than t symbol errors
    # in the parity of one codeword, so only the RS flag rejects the image
    for macros in (8, 512):
        image = [int(line, 16) for line in open(args.out / f"clean_{macros}_otp.hex")]
        body_start = HEADER_WORDS
        body_words = 2 * macros + 1
        spans = []
        for start in range(0, body_words, DATA_WORDS):
            words_here = min(DATA_WORDS, body_words - start) + PARITY_WORDS
            spans.append((body_start, words_here))
            body_start += words_here
        errors = {}
        symbol_errors(rng, errors, spans[-1], T + 3, parity_only=True)
        with open(args.out / f"clean_{macros}_scrub_errors.txt", "w") as handle:
            handle.writelines(f"{a:03x} {m:08x}\n" for a, m in sorted(errors.items()))
        print(f"  clean_{macros}_scrub_errors: {len(errors)} words with errors in the last codeword")
        assert len(image) == body_start

    # Clean image for the reset cases
    words = random_repair_words(rng, 512)
    image, _ = build_image(512, payload_of(words))
    write_case(args.out, "reset_mid_load_512", image, {}, words)

    print("Loader images written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
