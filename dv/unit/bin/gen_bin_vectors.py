#!/usr/bin/env python3
import argparse
import random
import struct
from fractions import Fraction
from pathlib import Path

CLS_ZERO, CLS_FINITE, CLS_INF, CLS_QNAN, CLS_SNAN = range(5)
RM_TIES_EVEN, RM_TIES_AWAY, RM_UP, RM_DOWN, RM_ZERO = range(5)
FLAG_INVALID, FLAG_OVERFLOW, FLAG_UNDERFLOW, FLAG_INEXACT = 1, 4, 8, 16

P = 16
QMIN, QMAX = -398, 369
B2D_STEP = 32
PAYLOAD_LIMIT = 10**15
EMIN, ETINY = -1022, -1074
MAX_FINITE = 0x7FEFFFFFFFFFFFFF
INFINITY = 0x7FF0000000000000
ROOT = Path(__file__).resolve().parents[3]


def bcd(value):
    return "%034d" % value


def floor_log(value, base):
    estimate = value.numerator.bit_length() - value.denominator.bit_length()
    estimate = int(estimate * 0.30103) if base == 10 else estimate
    while Fraction(base) ** estimate > value:
        estimate -= 1
    while Fraction(base) ** (estimate + 1) <= value:
        estimate += 1
    return estimate


def round_integer(value, negative, rmode):
    whole = value.numerator // value.denominator
    rest = value - whole
    if rest == 0:
        return whole, False
    half = Fraction(1, 2)
    if rmode == RM_TIES_EVEN:
        up = rest > half or (rest == half and whole % 2 == 1)
    elif rmode == RM_TIES_AWAY:
        up = rest >= half
    elif rmode == RM_UP:
        up = not negative
    elif rmode == RM_DOWN:
        up = negative
    else:
        up = False
    return whole + int(up), True


# decimal64 result of an exact nonzero value, as a 16-digit coefficient and its exponent
def to_decimal(value, negative, rmode):
    exponent = floor_log(value, 10) - (P - 1)
    coef, inexact = round_integer(value / Fraction(10) ** exponent, negative, rmode)
    if coef == 10**P:
        coef //= 10
        exponent += 1
    return coef, exponent, FLAG_INEXACT if inexact else 0


# binary64 image and flags of an exact nonzero value
def to_binary(value, negative, rmode):
    lead = floor_log(value, 2)
    tiny = lead < EMIN
    lsb = ETINY if tiny else lead - 52
    kept, inexact = round_integer(value / Fraction(2) ** lsb, negative, rmode)
    flags = FLAG_INEXACT if inexact else 0
    if tiny and inexact:
        flags |= FLAG_UNDERFLOW
    if kept == 2**53:
        kept //= 2
        lsb += 1
    if kept < 2**52:
        image = kept
    else:
        image = ((lsb + 52 + 1023) << 52) | (kept - 2**52)
    if image >= INFINITY:
        flags = FLAG_OVERFLOW | FLAG_INEXACT
        toward = {RM_TIES_EVEN: True, RM_TIES_AWAY: True, RM_UP: not negative,
                  RM_DOWN: negative, RM_ZERO: False}[rmode]
        image = INFINITY if toward else MAX_FINITE
    return image | (int(negative) << 63), flags


class Vector:
    def __init__(self, direction, sign, cls, exponent, coef, results):
        self.direction = direction
        self.sign = sign
        self.cls = cls
        self.exponent = exponent
        self.coef = coef
        self.results = results

    def line(self, rmode, gap, flush_at, flush_self):
        fields = [self.direction, self.sign, self.cls, self.exponent, bcd(self.coef), rmode, gap,
                  flush_at, int(flush_self)]
        for value, exponent, flags in self.results:
            fields += ["%016x" % value, exponent, flags]
        return " ".join(map(str, fields))


def b2d_vector(image):
    sign = image >> 63
    biased = (image >> 52) & 0x7FF
    trailing = image & (2**52 - 1)
    if biased == 0x7FF:
        if trailing == 0:
            return Vector("b2d", sign, CLS_INF, 0, 0, [(0, 0, 0)] * 5)
        cls = CLS_QNAN if trailing >> 51 else CLS_SNAN
        payload = trailing & (2**51 - 1)
        kept = payload if payload < PAYLOAD_LIMIT else 0
        flags = FLAG_INVALID if cls == CLS_SNAN else 0
        return Vector("b2d", sign, cls, 0, payload, [(int("%d" % kept, 16), 0, flags)] * 5)
    if biased == 0 and trailing == 0:
        return Vector("b2d", sign, CLS_ZERO, 0, 0, [(0, 0, 0)] * 5)
    m = trailing | (int(biased != 0) << 52)
    e = max(biased, 1) - 1075
    fine = e % B2D_STEP
    value = Fraction(m) * Fraction(2) ** e
    results = []
    for rmode in range(5):
        coef, exponent, flags = to_decimal(value, sign, rmode)
        results.append((int("%d" % coef, 16), exponent, flags))
    return Vector("b2d", sign, CLS_FINITE, e - fine, m << fine, results)


def d2b_vector(sign, cls, coef, exponent):
    if cls == CLS_FINITE and coef == 0:
        cls = CLS_ZERO
    if cls != CLS_FINITE:
        flags = FLAG_INVALID if cls == CLS_SNAN else 0
        kept = coef if cls in (CLS_QNAN, CLS_SNAN) else 0
        return Vector("d2b", sign, cls, exponent if cls == CLS_ZERO else 0, kept,
                      [(int("%d" % kept, 16), 0, flags)] * 5)
    assert 0 < coef < 10**P and QMIN <= exponent <= QMAX, (coef, exponent)
    value = Fraction(coef) * Fraction(10) ** exponent
    results = [to_binary(value, sign, rmode) for rmode in range(5)]
    return Vector("d2b", sign, cls, exponent, coef,
                  [(image, 0, flags) for image, flags in results])


def random_double(rng, biased=None):
    if biased is None:
        biased = rng.randrange(0, 0x7FF)
    return (rng.getrandbits(1) << 63) | (biased << 52) | rng.getrandbits(52)


def image_of(value):
    return struct.unpack("<Q", struct.pack("<d", value))[0]


def b2d_images(rng):
    images = [0x3FE0000000000000, 0x4450000000000000, 0x4415AF1D78B58C40, 0x0000000000000000,
              0x8000000000000000, 0x7FF0000000000000, 0xFFF0000000000000, 0x0000000000000001,
              0x800FFFFFFFFFFFFF, 0x0010000000000000, 0x7FEFFFFFFFFFFFFF, 0xFFEFFFFFFFFFFFFF,
              0x3FF0000000000000, 0x4340000000000000, 0x433FFFFFFFFFFFFF]
    # NaN payloads around the limit of the decimal payload field
    for payload in (0, 1, PAYLOAD_LIMIT - 1, PAYLOAD_LIMIT, 2**51 - 1, 123456789012345):
        images.append(0x7FF8000000000000 | payload)
        if payload:
            images.append(0xFFF0000000000000 | payload)
    # exact values: integers, powers of two, and halves of 16-digit odd integers (midpoints)
    for k in range(-80, 100, 3):
        images.append(image_of(2.0**k))
    for _ in range(40):
        images.append(image_of(float(rng.randrange(1, 2**53))))
        odd = rng.randrange(10**15, 2**53) | 1
        images.append(image_of(odd / 2))
        images.append(image_of(rng.randrange(1, 2**53) / 2**rng.randrange(1, 30)))
    # every coarse part of the exponent with several fine parts, and every fine part
    for coarse in range(-34, 31):
        for fine in rng.sample(range(B2D_STEP), 4):
            e = coarse * B2D_STEP + fine
            if -1074 <= e <= 971:
                biased = e + 1075 if e > -1074 else rng.choice((0, 1))
                images.append(random_double(rng, biased))
    for fine in range(B2D_STEP):
        images.append(random_double(rng, 1023 + fine))
    # subnormals of every length
    for bits in range(1, 53):
        images.append(rng.getrandbits(bits) | (1 << (bits - 1)) | (rng.getrandbits(1) << 63))
    # binary64 neighbours of 16-digit decimal midpoints
    for _ in range(120):
        exponent = rng.randrange(-340, 290)
        midpoint = Fraction(2 * rng.randrange(10**15, 10**16) + 1, 2) * Fraction(10) ** exponent
        nearest = image_of(float(midpoint))
        images += [nearest, nearest + 1, nearest - 1]
    for _ in range(300):
        images.append(random_double(rng))
    return images


def d2b_inputs(rng):
    inputs = [(0, 3, -324), (0, 8, -324), (0, 2225073858507201, -323), (0, 2225073858507202, -323),
              (0, 1, 309), (1, 1, 309), (0, 9999999999999999, 369), (1, 9999999999999999, 369),
              (0, 1797693134862316, 293), (0, 1797693134862315, 293), (0, 1, -398), (1, 1, -398),
              (0, 2470328229206232, -339), (0, 2470328229206233, -339), (0, 4940656458412465, -339),
              (0, 5, -1), (0, 125, -3), (0, 1, 0), (1, 7, 0), (0, 9007199254740992, 0),
              (0, 9007199254740993, 0), (0, 9007199254740995, 0), (0, 9999999999999999, 0),
              (0, 1, 22), (0, 1, 23), (0, 4503599627370497, 0)]
    # exact binary midpoints: odd integers from 2^53 to 10^16
    for _ in range(40):
        inputs.append((rng.getrandbits(1), rng.randrange(2**53 + 1, 10**16, 2), 0))
    # exact values: integers below 2^53 and powers of two with few digits
    for _ in range(40):
        inputs.append((rng.getrandbits(1), rng.randrange(1, 2**53), 0))
        k = rng.randrange(1, 23)
        inputs.append((0, 5**k * rng.choice((1, 3, 7)) % 10**P, -k))
    # every coefficient length, every leading-digit exponent
    for e10 in range(-398, 385):
        length = rng.randrange(1, P + 1)
        coef = rng.randrange(10 ** (length - 1), 10**length)
        exponent = e10 - length + 1
        if QMIN <= exponent <= QMAX:
            inputs.append((rng.getrandbits(1), coef, exponent))
    for length in range(1, P + 1):
        for _ in range(6):
            coef = rng.randrange(10 ** (length - 1), 10**length)
            inputs.append((rng.getrandbits(1), coef, rng.randrange(QMIN, QMAX + 1)))
    # 16-digit decimals next to binary64 midpoints
    for _ in range(150):
        image = random_double(rng, rng.randrange(1, 0x7FF))
        biased = (image >> 52) & 0x7FF
        m = (image & (2**52 - 1)) | 2**52
        midpoint = Fraction(2 * m + 1) * Fraction(2) ** (biased - 1076)
        exponent = floor_log(midpoint, 10) - (P - 1)
        low = midpoint.numerator * 10 ** max(-exponent, 0) // (
            midpoint.denominator * 10 ** max(exponent, 0))
        for coef in (low, low + 1):
            if coef < 10**P and QMIN <= exponent <= QMAX:
                inputs.append((image >> 63, coef, exponent))
    return inputs


def d2b_specials():
    vectors = []
    for sign in (0, 1):
        for exponent in (QMIN, 0, QMAX):
            vectors.append(d2b_vector(sign, CLS_ZERO, 0, exponent))
        vectors.append(d2b_vector(sign, CLS_INF, 0, 0))
        for payload in (0, 1, PAYLOAD_LIMIT - 1, 4711):
            vectors.append(d2b_vector(sign, CLS_QNAN, payload, 0))
            vectors.append(d2b_vector(sign, CLS_SNAN, payload, 0))
    return vectors


def worst_vectors(path):
    vectors = []
    for text in Path(path).read_text().splitlines():
        text = text.split("#")[0].strip()
        if not text:
            continue
        kind, operand = text.split()
        if kind == "b2d":
            vectors.append(b2d_vector(int(operand, 16)))
        elif kind == "d2b":
            coef, exponent = operand.upper().split("E")
            sign = int(coef.startswith("-"))
            vectors.append(d2b_vector(sign, CLS_FINITE, abs(int(coef)), int(exponent)))
        else:
            raise SystemExit(f"gen_bin_vectors: unknown case {text}")
    if not vectors:
        raise SystemExit(f"gen_bin_vectors: no cases in {path}")
    return vectors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--worst", default=str(ROOT / "dv/tests/cases/bin_worst.txt"))
    args = parser.parse_args()
    rng = random.Random(args.seed)

    worst = worst_vectors(args.worst)
    vectors = list(worst)
    vectors += [b2d_vector(image) for image in b2d_images(rng)]
    vectors += [d2b_vector(sign, CLS_FINITE, coef, exponent)
                for sign, coef, exponent in d2b_inputs(rng)]
    vectors += d2b_specials()
    rng.shuffle(vectors)

    # mostly back to back, every third cycle, with some longer gaps and some flushes
    with open(args.out, "w") as out:
        for vector in vectors:
            gap = 3 if rng.random() < 0.8 else rng.randrange(4, 20)
            flush_at = rng.randrange(0, 17) if rng.random() < 0.06 else -1
            out.write(vector.line(rng.randrange(5), gap, flush_at, rng.random() < 0.3) + "\n")
        # the worst cases once more, back to back and out of reach of every flush
        for number, vector in enumerate(worst):
            out.write(vector.line(rng.randrange(5), 20 if number == 0 else 3, -1, False) + "\n")
    print(f"gen_bin_vectors: {len(vectors) + len(worst)} vectors, {len(worst)} cases from {args.worst} "
          "in the stream and again at its end")


if __name__ == "__main__":
    main()
