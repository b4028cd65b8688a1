#!/usr/bin/env python3
# Checks dumped results against correctly rounded exact sums

import sys
from collections import defaultdict
from decimal import Decimal, localcontext
from fractions import Fraction

import numpy as np

NUM_ELEMS = 64
MIN_CORRECT_SHARE = 0.99
MAX_ULPS = 2

FP32_MANT_BITS = 23
FP32_EMIN = -126
FP32_EMAX = 127
FP32_INF = 0x7F800000
FP32_SIGN = 0x80000000


def to_fraction(bits):
    return Fraction(float(np.uint32(bits).view(np.float32)))


def is_finite(bits):
    return (bits & FP32_INF) != FP32_INF


def round_to_fp32(value):
    """Round a rational to binary32 bits, nearest even, subnormals kept."""
    if value == 0:
        return 0
    sign = FP32_SIGN if value < 0 else 0
    magnitude = abs(value)

    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    exponent = max(exponent, FP32_EMIN)

    scaled = magnitude / Fraction(2) ** (exponent - FP32_MANT_BITS)
    mantissa, remainder = divmod(scaled.numerator, scaled.denominator)
    twice = 2 * remainder
    if twice > scaled.denominator or (twice == scaled.denominator and mantissa & 1):
        mantissa += 1
    if mantissa == 1 << (FP32_MANT_BITS + 1):
        mantissa >>= 1
        exponent += 1

    if exponent > FP32_EMAX:
        return sign | FP32_INF
    if mantissa < 1 << FP32_MANT_BITS:
        return sign | mantissa
    biased = exponent - FP32_EMIN + 1
    return sign | (biased << FP32_MANT_BITS) | (mantissa - (1 << FP32_MANT_BITS))


def ordered(bits):
    return -(bits & ~FP32_SIGN & 0xFFFFFFFF) if bits & FP32_SIGN else bits


def decimal_text(value):
    with localcontext() as context:
        context.prec = 12
        return str(Decimal(value.numerator) / Decimal(value.denominator))


def parse_words(fields, line_number):
    if len(fields) != NUM_ELEMS:
        raise ValueError(f"line {line_number}: expected {NUM_ELEMS} values, found {len(fields)}")
    return [int(field, 16) for field in fields]


def main():
    if len(sys.argv) != 2:
        print("usage: exact_check.py DUMP", file=sys.stderr)
        return 2

    pending = defaultdict(list)
    counted = 0
    correct = 0
    by_distance = defaultdict(int)
    non_finite = 0
    results = 0
    problems = 0

    with open(sys.argv[1]) as dump:
        for line_number, line in enumerate(dump, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue

            # Contribution lines wait for the result of their key
            if fields[0] == "X" and len(fields) == NUM_ELEMS + 4:
                key = (int(fields[1]), int(fields[2]))
                pending[key].append(parse_words(fields[4:], line_number))
                continue
            if fields[0] != "R" or len(fields) != NUM_ELEMS + 3:
                raise ValueError(f"line {line_number}: cannot parse: {line.strip()[:60]}")

            key = (int(fields[1]), int(fields[2]))
            seen = parse_words(fields[3:], line_number)
            contributions = pending.pop(key, [])
            results += 1
            if not contributions:
                print(f"no contributions: flow {key[0]} seq {key[1]} (line {line_number})")
                problems += 1
                continue

            for element in range(NUM_ELEMS):
                values = [words[element] for words in contributions]
                seen_bits = seen[element]

                # Infinities and NaNs are listed, not scored
                if not all(is_finite(bits) for bits in values + [seen_bits]):
                    non_finite += 1
                    print(f"non-finite: flow {key[0]} seq {key[1]} element {element} "
                          f"seen 0x{seen_bits:08x} inputs "
                          + " ".join(f"0x{bits:08x}" for bits in values))
                    continue

                exact = sum((to_fraction(bits) for bits in values), Fraction(0))
                expected_bits = round_to_fp32(exact)
                if not is_finite(expected_bits):
                    non_finite += 1
                    print(f"non-finite: flow {key[0]} seq {key[1]} element {element} "
                          f"exact sum {decimal_text(exact)} overflows, seen 0x{seen_bits:08x}")
                    continue

                counted += 1
                if exact == 0 and seen_bits & ~FP32_SIGN == 0:
                    correct += 1
                    continue
                if seen_bits == expected_bits:
                    correct += 1
                    continue

                distance = abs(ordered(seen_bits) - ordered(expected_bits))
                by_distance[min(distance, MAX_ULPS + 1)] += 1
                print(f"miss: flow {key[0]} seq {key[1]} element {element} "
                      f"exact {decimal_text(exact)} expected 0x{expected_bits:08x} "
                      f"seen 0x{seen_bits:08x} ulps {distance}")

    for key, contributions in sorted(pending.items()):
        print(f"warning: flow {key[0]} seq {key[1]} has {len(contributions)} contributions "
              "and no result")

    def share(count):
        return 100.0 * count / counted if counted else 0.0

    beyond = by_distance[MAX_ULPS + 1]
    print(f"{results} results, {counted} elements: "
          f"{correct} correctly rounded ({share(correct):.2f}%), "
          + ", ".join(f"{by_distance[d]} off by {d} ulp ({share(by_distance[d]):.2f}%)"
                      for d in range(1, MAX_ULPS + 1))
          + f", {beyond} beyond {MAX_ULPS} ulp ({share(beyond):.2f}%), "
          f"{non_finite} non-finite not scored")

    passed = (counted > 0 and problems == 0 and beyond == 0
              and correct >= MIN_CORRECT_SHARE * counted)
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
