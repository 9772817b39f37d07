#!/usr/bin/env python3
"""Write Reed-Solomon vectors from reedsolo and galois for the harness's own codec.

Every line is one shortened codeword as the packet framing uses it:
    E t data codeword            systematic encoding
    D t received ok corrected    decoding, ok 1 with the corrected codeword, 0 if flagged
Symbols are hex strings, first symbol sent first.
"""

import argparse
import random
import sys

import galois
import reedsolo

FIELD = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)


def codec(t):
    return reedsolo.RSCodec(2 * t, fcr=0, prim=0x11D, generator=2, c_exp=8)


def galois_code(t):
    # The full-length code, shortened by leading zeros
    return galois.ReedSolomon(255, 255 - 2 * t, c=0, field=FIELD)


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=6)
    args = parser.parse_args(argv)
    rng = random.Random(args.seed)
    lines = 0
    with open(args.output, "w") as out:
        for t in range(1, 17):
            rs = codec(t)
            code = galois_code(t)
            max_words = (255 - 2 * t) // 4
            for case in range(args.count):
                words = [1, max_words, rng.randint(1, max_words)][case % 3]
                data = bytes(rng.randrange(256) for _ in range(4 * words))
                codeword = bytes(rs.encode(data))

                # Cross-check the encoding with galois
                shorten = 255 - 2 * t - len(data)
                full = code.encode(FIELD([0] * shorten + list(data)))
                if bytes(int(x) for x in full[shorten:]) != codeword:
                    print(f"galois and reedsolo differ at t = {t}", file=sys.stderr)
                    return 1
                out.write(f"E {t} {data.hex()} {codeword.hex()}\n")
                lines += 1

                # Decode with up to t + 3 symbol errors
                errors = rng.choice([0, 1, t, t, t + 1, t + 3])
                received = bytearray(codeword)
                for position in rng.sample(range(len(received)), min(errors, len(received))):
                    received[position] ^= rng.randrange(1, 256)
                try:
                    corrected = bytes(rs.decode(bytes(received))[1])
                    ok = 1
                except reedsolo.ReedSolomonError:
                    corrected = bytes(received)
                    ok = 0
                # galois must agree on success and on the corrected word
                decoded, n_errors = code.decode(
                    FIELD([0] * shorten + list(received)), output="codeword", errors=True)
                # A correction inside the shortened zeros is a failure of the short code
                galois_ok = int(n_errors) >= 0 and not any(int(x) for x in decoded[:shorten])
                if galois_ok != bool(ok) or (ok and bytes(int(x) for x in decoded[shorten:]) != corrected):
                    print(f"galois and reedsolo disagree on a decode at t = {t}", file=sys.stderr)
                    ok = -1
                out.write(f"D {t} {bytes(received).hex()} {ok} {corrected.hex()}\n")
                lines += 1
    print(f"RS vectors: {lines} lines written to {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
