#!/usr/bin/env python3
"""Write the vdf_unpack unit vectors.

Expected operands come from the decoder below, written from IEEE 754-2008 section 3.5.2, with
every value held as a decimal.Decimal. DPD declets are decoded by inverting the encoding table,
and an image is non-canonical exactly when the canonical encoding of its value differs from it.
A binary64 source is read through Python's own float and exact fractions, and its expected operand
is the integer coefficient of the value at an exponent that is a multiple of 32, below its quantum
(microarchitecture manual, section vdf_unpack).
"""

import argparse
import math
import os
import random
import struct
from decimal import Decimal
from fractions import Fraction

CLS_ZERO, CLS_FINITE, CLS_INF, CLS_QNAN, CLS_SNAN = range(5)
UNPACK_LAT = 2
TAG_MOD = 128


class Format:
    def __init__(self, width, precision, bias, exp_cont, trailing):
        self.width = width
        self.p = precision
        self.bias = bias
        self.exp_cont = exp_cont
        self.trailing = trailing
        self.comb = exp_cont + 5
        self.emax_biased = 3 * (1 << exp_cont) - 1
        self.coef_max = 10 ** precision - 1
        self.payload_max = 10 ** (precision - 1) - 1


D64 = Format(64, 16, 398, 8, 50)
D128 = Format(128, 34, 6176, 12, 110)

OP = dict(ADD=0x00, SUB=0x01, MUL=0x02, FMA=0x03, DIV=0x04, SQRT=0x05, REM=0x06, CMPQ=0x08,
          CMPS=0x09, MIN=0x0a, MAX=0x0b, QUANT=0x0c, RESCALE=0x0d, RINT=0x0e, RINTX=0x0f,
          COPY=0x10, NEG=0x11, ABS=0x12, EXP=0x18, LN=0x19, LOG10=0x1a, EXP10=0x1b,
          CVT_D64DPD=0x20, CVT_D64BID=0x21, CVT_D128DPD=0x22, CVT_D128BID=0x23,
          CVT_FROM_S64=0x24, CVT_FROM_U64=0x25, CVT_TO_S64=0x26, CVT_TO_U64=0x27,
          CVT_FROM_PACKED=0x28, CVT_TO_PACKED_LO=0x29, CVT_TO_PACKED_HI=0x2a,
          CVT_FROM_B64=0x2c, CVT_TO_B64=0x2d, SR_READ=0x30, SR_WRITE=0x31)
INTEGER_OPS = (OP["CVT_FROM_S64"], OP["CVT_FROM_U64"])
IMMEDIATE_OPS = INTEGER_OPS + (OP["CVT_FROM_B64"],)
BINARY_OPS = (OP["CVT_FROM_B64"], OP["CVT_TO_B64"])
COARSE_STEP = 32
RMODES = (0, 1, 2, 3, 4, 7)


def sources(op):
    """Register sources of an operation, from the interface manual's operation table."""
    two = ("ADD", "SUB", "MUL", "DIV", "REM", "CMPQ", "CMPS", "MIN", "MAX", "QUANT", "CVT_FROM_PACKED")
    none = ("SR_READ", "SR_WRITE", "CVT_FROM_S64", "CVT_FROM_U64", "CVT_FROM_B64")
    if op in (OP[name] for name in two):
        return [0, 1]
    if op == OP["FMA"]:
        return [0, 1, 2]
    if op in (OP[name] for name in none):
        return []
    return [0]


# DPD declets


def bits_of(digit):
    return (digit >> 3) & 1, (digit >> 2) & 1, (digit >> 1) & 1, digit & 1


def dpd_encode(number):
    a, b, c, d = bits_of(number // 100)
    e, f, g, h = bits_of(number // 10 % 10)
    i, j, k, m = bits_of(number % 10)
    table = {
        (0, 0, 0): ((b, c, d), (f, g, h), 0, (j, k, m)),
        (0, 0, 1): ((b, c, d), (f, g, h), 1, (0, 0, m)),
        (0, 1, 0): ((b, c, d), (j, k, h), 1, (0, 1, m)),
        (0, 1, 1): ((b, c, d), (1, 0, h), 1, (1, 1, m)),
        (1, 0, 0): ((j, k, d), (f, g, h), 1, (1, 0, m)),
        (1, 0, 1): ((f, g, d), (0, 1, h), 1, (1, 1, m)),
        (1, 1, 0): ((j, k, d), (0, 0, h), 1, (1, 1, m)),
        (1, 1, 1): ((0, 0, d), (1, 1, h), 1, (1, 1, m)),
    }
    pqr, stu, v, wxy = table[(a, e, i)]
    value = 0
    for bit in pqr + stu + (v,) + wxy:
        value = 2 * value + bit
    return value


DPD_CANONICAL = {dpd_encode(n): n for n in range(1000)}
assert len(DPD_CANONICAL) == 1000
DPD_NONCANONICAL = [x for x in range(1024) if x not in DPD_CANONICAL]
assert len(DPD_NONCANONICAL) == 24


def dpd_decode(declet):
    if declet in DPD_CANONICAL:
        return DPD_CANONICAL[declet]
    # the 24 others have three large digits, where bits 9 and 8 carry nothing
    assert declet & 0x06e == 0x06e
    return DPD_CANONICAL[declet & 0x0ff]


def declets_value(trailing, count):
    value = 0
    for index in reversed(range(count)):
        value = 1000 * value + dpd_decode((trailing >> (10 * index)) & 0x3ff)
    return value


def declets_image(value, count):
    image = 0
    for index in range(count):
        image |= dpd_encode(value % 1000) << (10 * index)
        value //= 1000
    return image


# images and values


def make_decimal(sign, coefficient, exponent):
    return Decimal((sign, tuple(int(ch) for ch in str(coefficient)), exponent))


def make_nan(sign, signaling, payload):
    digits = tuple(int(ch) for ch in str(payload)) if payload else ()
    return Decimal((sign, digits, "N" if signaling else "n"))


def decode(image, fmt, bid):
    image &= (1 << fmt.width) - 1
    sign = image >> (fmt.width - 1)
    comb = (image >> fmt.trailing) & ((1 << fmt.comb) - 1)
    trailing = image & ((1 << fmt.trailing) - 1)
    top = comb >> (fmt.comb - 5)
    if top == 0b11110:
        return Decimal((sign, (0,), "F"))
    if top == 0b11111:
        signaling = (comb >> (fmt.comb - 6)) & 1
        if bid:
            payload = trailing if trailing <= fmt.payload_max else 0
        else:
            payload = declets_value(trailing, fmt.trailing // 10)
        return make_nan(sign, signaling, payload)
    large = (top >> 3) == 0b11
    if bid:
        if large:
            exponent = (comb >> 1) & ((1 << (fmt.exp_cont + 2)) - 1)
            coefficient = ((8 + (comb & 1)) << fmt.trailing) | trailing
        else:
            exponent = comb >> 3
            coefficient = ((comb & 7) << fmt.trailing) | trailing
        if coefficient > fmt.coef_max:
            coefficient = 0
    else:
        exp_top = (top >> 1) & 3 if large else top >> 3
        lead = 8 + (top & 1) if large else top & 7
        exponent = (exp_top << fmt.exp_cont) | (comb & ((1 << fmt.exp_cont) - 1))
        coefficient = lead * 10 ** (fmt.p - 1) + declets_value(trailing, fmt.trailing // 10)
    return make_decimal(sign, coefficient, exponent - fmt.bias)


def encode(value, fmt, bid):
    """Canonical image of a decoded value."""
    parts = value.as_tuple()
    image = parts.sign << (fmt.width - 1)
    special_shift = fmt.width - 6
    if parts.exponent == "F":
        return image | (0b11110 << special_shift)
    digits = int("".join(str(d) for d in parts.digits)) if parts.digits else 0
    if parts.exponent in ("n", "N"):
        image |= 0b11111 << special_shift
        if parts.exponent == "N":
            image |= 1 << (special_shift - 1)
        return image | (digits if bid else declets_image(digits, fmt.trailing // 10))
    exponent = parts.exponent + fmt.bias
    assert 0 <= exponent <= fmt.emax_biased and digits <= fmt.coef_max
    if bid:
        if digits >> (fmt.trailing + 3):
            comb = (0b11 << (fmt.comb - 2)) | (exponent << 1) | ((digits >> fmt.trailing) & 1)
        else:
            comb = (exponent << 3) | (digits >> fmt.trailing)
        return image | (comb << fmt.trailing) | (digits & ((1 << fmt.trailing) - 1))
    lead = digits // 10 ** (fmt.p - 1)
    exp_top = exponent >> fmt.exp_cont
    if lead >= 8:
        top = 0b11000 | (exp_top << 1) | (lead & 1)
    else:
        top = (exp_top << 3) | lead
    comb = (top << fmt.exp_cont) | (exponent & ((1 << fmt.exp_cont) - 1))
    return image | (comb << fmt.trailing) | declets_image(digits % 10 ** (fmt.p - 1), fmt.trailing // 10)


def expected_lane(value, canonical):
    parts = value.as_tuple()
    digits = int("".join(str(d) for d in parts.digits)) if parts.digits else 0
    if parts.exponent == "F":
        cls, coefficient, exponent = CLS_INF, 0, 0
    elif parts.exponent in ("n", "N"):
        cls = CLS_SNAN if parts.exponent == "N" else CLS_QNAN
        coefficient, exponent = digits, 0
    else:
        cls = CLS_ZERO if digits == 0 else CLS_FINITE
        coefficient, exponent = digits, parts.exponent
    bcd = int(str(coefficient), 16)
    return (parts.sign, cls, exponent, bcd, 0 if canonical else 1)


def decode_lane(image, fmt, bid):
    width_mask = (1 << fmt.width) - 1
    value = decode(image, fmt, bid)
    return expected_lane(value, encode(value, fmt, bid) == image & width_mask)


def integer_lane(op, imm):
    value = imm - (1 << 64) if op == OP["CVT_FROM_S64"] and imm >> 63 else imm
    return expected_lane(Decimal(value), True)


def binary64_lane(imm):
    """Sign, class, exponent, BCD coefficient and non-canonical flag of a binary64 image."""
    x = struct.unpack("<d", imm.to_bytes(8, "little"))[0]
    sign = imm >> 63
    if math.isinf(x):
        return (sign, CLS_INF, 0, 0, 0)
    if math.isnan(x):
        # the quiet bit and the payload are fields of the image, not of the value
        quiet = (imm >> 51) & 1
        return (sign, CLS_QNAN if quiet else CLS_SNAN, 0, int(str(imm & ((1 << 51) - 1)), 16), 0)
    if x == 0:
        return (sign, CLS_ZERO, 0, 0, 0)
    # quantum exponent: 52 below the leading bit, but never below the subnormal quantum
    leading = math.frexp(x)[1] - 1
    quantum = max(leading - 52, -1074)
    exponent = COARSE_STEP * math.floor(quantum / COARSE_STEP)
    coefficient = Fraction(abs(x)) / Fraction(2) ** exponent
    assert coefficient.denominator == 1 and coefficient < 2 ** 84, (hex(imm), coefficient)
    assert Fraction(abs(x)) == coefficient * Fraction(2) ** exponent
    return (sign, CLS_FINITE, exponent, int(str(coefficient.numerator), 16), 0)


def immediate_lane(op, imm):
    return binary64_lane(imm) if op == OP["CVT_FROM_B64"] else integer_lane(op, imm)


def self_check(rng):
    for fmt in (D64, D128):
        for bid in (False, True):
            for _ in range(2000):
                exponent = rng.randint(-fmt.bias, fmt.emax_biased - fmt.bias)
                coefficient = rng.randint(0, fmt.coef_max) >> rng.randint(0, 4 * fmt.p)
                value = make_decimal(rng.getrandbits(1), coefficient, exponent)
                image = encode(value, fmt, bid)
                back = decode(image, fmt, bid)
                assert back.as_tuple() == value.as_tuple(), (value, back)
    for declet in range(1024):
        number = dpd_decode(declet)
        assert (dpd_encode(number) == declet) == (declet in DPD_CANONICAL)


# operand images


def random_declets(rng, count, noncanonical_rate=0.05):
    image = 0
    for index in range(count):
        if rng.random() < noncanonical_rate:
            declet = rng.choice(DPD_NONCANONICAL)
        else:
            declet = rng.getrandbits(10)
        image |= declet << (10 * index)
    return image


def with_fields(fmt, sign, comb, trailing):
    return (sign << (fmt.width - 1)) | (comb << fmt.trailing) | trailing


def junk_high(rng, fmt, image):
    """Decimal64 sources ignore bits 127:64, so fill them."""
    if fmt is D64 and rng.random() < 0.7:
        image |= rng.getrandbits(64) << 64
    return image


def random_image(rng, fmt, bid):
    kind = rng.random()
    if kind < 0.3:
        return rng.getrandbits(128)
    sign = rng.getrandbits(1)
    if kind < 0.45:
        comb = (rng.choice((0b11110, 0b11111)) << (fmt.comb - 5)) | rng.getrandbits(fmt.comb - 5)
        if rng.random() < 0.5:
            comb &= ~((1 << (fmt.comb - 6)) - 1)
        trailing = rng.getrandbits(fmt.trailing) if rng.random() < 0.5 else 0
        return junk_high(rng, fmt, with_fields(fmt, sign, comb, trailing))
    if bid:
        coefficient = rng.choice((
            rng.randint(0, fmt.coef_max),
            rng.randint(0, fmt.coef_max) >> rng.randint(0, 4 * fmt.p),
            rng.randint(fmt.coef_max - 1000, fmt.coef_max + 1000),
            rng.getrandbits(fmt.trailing + 3),
        ))
        exponent = rng.randint(0, fmt.emax_biased)
        if coefficient >> (fmt.trailing + 3) == 0 and rng.random() < 0.8:
            comb = (exponent << 3) | (coefficient >> fmt.trailing)
        else:
            comb = (0b11 << (fmt.comb - 2)) | (exponent << 1) | ((coefficient >> fmt.trailing) & 1)
        image = with_fields(fmt, sign, comb, coefficient & ((1 << fmt.trailing) - 1))
    else:
        comb = rng.getrandbits(fmt.comb)
        if comb >> (fmt.comb - 4) == 0b1111:
            comb ^= 1 << (fmt.comb - 1)
        image = with_fields(fmt, sign, comb, random_declets(rng, fmt.trailing // 10))
    return junk_high(rng, fmt, image)


def bid_boundaries(fmt):
    """Coefficients and payloads at the edges of the BID encoding."""
    images = []
    largest_large_form = (9 << fmt.trailing) | ((1 << fmt.trailing) - 1)
    values = [0, 1, fmt.coef_max, fmt.coef_max + 1, (1 << (fmt.trailing + 3)) - 1,
              1 << (fmt.trailing + 3), (1 << (fmt.trailing + 3)) + 1, largest_large_form]
    for coefficient in values:
        for exponent in (0, fmt.bias, fmt.emax_biased):
            for sign in (0, 1):
                if coefficient >> (fmt.trailing + 3):
                    high = (coefficient >> fmt.trailing) & 0xf
                    if high >> 1 != 0b100:
                        continue
                    comb = (0b11 << (fmt.comb - 2)) | (exponent << 1) | (high & 1)
                else:
                    comb = (exponent << 3) | (coefficient >> fmt.trailing)
                images.append(with_fields(fmt, sign, comb, coefficient & ((1 << fmt.trailing) - 1)))
    # decimal64 large-form coefficients up to 10^16 - 1 are canonical values
    if fmt is D64:
        for coefficient in (1 << 53, fmt.coef_max, fmt.coef_max + 1, largest_large_form):
            comb = (0b11 << (fmt.comb - 2)) | (fmt.bias << 1) | ((coefficient >> fmt.trailing) & 1)
            images.append(with_fields(fmt, 0, comb, coefficient & ((1 << fmt.trailing) - 1)))
    # the 11-form with every free bit set, just below the special patterns
    comb = (1 << fmt.comb) - 1 - (1 << (fmt.comb - 4))
    images.append(with_fields(fmt, 1, comb, (1 << fmt.trailing) - 1))
    images.append(with_fields(fmt, 0, comb, (1 << fmt.trailing) - 1))
    for payload in (fmt.payload_max, fmt.payload_max + 1, (1 << fmt.trailing) - 1, 0, 1):
        for signaling in (0, 1):
            comb = (0b11111 << (fmt.comb - 5)) | (signaling << (fmt.comb - 6))
            images.append(with_fields(fmt, signaling, comb, payload))
    return images


def specials(rng, fmt, bid):
    images = []
    for sign in (0, 1):
        base = 0b11110 << (fmt.comb - 5)
        images.append(with_fields(fmt, sign, base, 0))
        images.append(with_fields(fmt, sign, base | rng.getrandbits(fmt.comb - 5), rng.getrandbits(fmt.trailing)))
        images.append(with_fields(fmt, sign, base | 1, 0))
        images.append(with_fields(fmt, sign, base, 1 << (fmt.trailing - 1)))
        for signaling in (0, 1):
            base = (0b11111 << (fmt.comb - 5)) | (signaling << (fmt.comb - 6))
            longest = fmt.payload_max if bid else declets_image(fmt.payload_max, fmt.trailing // 10)
            images.append(with_fields(fmt, sign, base, longest))
            images.append(with_fields(fmt, sign, base | 1, longest))
            images.append(with_fields(fmt, sign, base | rng.getrandbits(fmt.comb - 6), rng.getrandbits(fmt.trailing)))
            if not bid:
                images.append(with_fields(fmt, sign, base, random_declets(rng, fmt.trailing // 10, 0.5)))
                images.append(with_fields(fmt, sign, base, declets_image(0, 0) | DPD_NONCANONICAL[-1]))
    return images


def exhaustive_declets(rng, fmt):
    """Every declet in every declet position, with random neighbours and combination field."""
    images = []
    count = fmt.trailing // 10
    for position in range(count):
        for declet in range(1024):
            trailing = random_declets(rng, count) & ~(0x3ff << (10 * position))
            trailing |= declet << (10 * position)
            comb = rng.getrandbits(fmt.comb)
            if comb >> (fmt.comb - 4) == 0b1111:
                comb ^= 1 << (fmt.comb - 2)
            images.append(with_fields(fmt, rng.getrandbits(1), comb, trailing))
    for top in range(32):
        comb = (top << fmt.exp_cont) | rng.getrandbits(fmt.exp_cont)
        images.append(with_fields(fmt, rng.getrandbits(1), comb, random_declets(rng, count)))
    return images


# schedule


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.cycle = 0
        self.tag = rng.randrange(TAG_MOD)
        self.ops = []
        self.flushes = []
        self.resets = []
        self.operations = 0

    def reset(self, length):
        self.resets.append((self.cycle, length))
        self.cycle += length

    def idle(self, cycles):
        self.cycle += cycles

    def operation(self, fmt, bid, images, op=None, illegal=False, imm=None):
        rng = self.rng
        d128 = fmt is D128
        if op is None:
            op = rng.choice(list(OP.values()))
        if imm is None:
            imm = rng.getrandbits(64)
        images = list(images) + [rng.getrandbits(128) for _ in range(3 - len(images))]
        # the binary64 conversions have no decimal128 side, so issue marks them illegal
        illegal = illegal or (op in BINARY_OPS and d128)
        used = [] if illegal else sources(op)
        integer = op in IMMEDIATE_OPS and not illegal
        if integer:
            order = [0]
        elif d128 and bid and used:
            order = list(used)
            rng.shuffle(order)
        else:
            order = []
        lanes = []
        for k in range(3):
            if illegal:
                check = False
            elif integer and k == 0:
                check = True
            elif d128 and bid:
                check = k in used and not integer
            else:
                check = True
            if not check:
                lanes.append(None)
            elif integer and k == 0:
                lanes.append(immediate_lane(op, imm))
            else:
                lanes.append(decode_lane(images[k], fmt, bid))
        record = dict(start=self.cycle, valid=self.cycle + max(len(order), 1) - 1, tag=self.tag,
                      cb_idx=rng.randrange(16), op=op, d128=int(d128), bid=int(bid),
                      rmode=rng.choice(RMODES), dst_en=rng.getrandbits(1), dst=rng.randrange(32),
                      imm=imm, hold=rng.randrange(5), illegal=int(illegal), images=images,
                      order="".join(str(k) for k in order) or "-", lanes=lanes)
        self.ops.append(record)
        self.cycle = record["valid"] + 1
        self.tag = (self.tag + 1) % TAG_MOD
        self.operations += 1
        return record

    def flush_at(self, record, offset, keep):
        tag = record["tag"] if keep else (record["tag"] - 1) % TAG_MOD
        self.flushes.append((record["valid"] + offset, tag))

    def finish(self, path):
        def older(a, b):
            return ((a - b) % TAG_MOD) >> 6 & 1

        last = 0
        out = []
        for start, length in self.resets:
            out.append(f"R {start} {length}")
        for cycle, tag in self.flushes:
            out.append(f"F {cycle} {tag}")
        for record in self.ops:
            valid = record["valid"]
            drop = any(cycle in (valid, valid + 1) and older(tag, record["tag"])
                       for cycle, tag in self.flushes)
            drop = drop or any(start <= valid + 1 < start + length for start, length in self.resets)
            fields = [record["start"], record["tag"], record["cb_idx"], record["op"], record["d128"],
                      record["bid"], record["rmode"], record["dst_en"], record["dst"],
                      f"{record['imm']:016x}", record["hold"], record["illegal"]]
            fields += [f"{image:032x}" for image in record["images"]]
            fields += [record["order"], int(drop)]
            mask = sum(1 << k for k, lane in enumerate(record["lanes"]) if lane is not None)
            fields.append(mask)
            for lane in record["lanes"]:
                sign, cls, exponent, bcd, noncanon = lane if lane else (0, 0, 0, 0, 0)
                fields += [sign, cls, exponent, f"{bcd:034x}", noncanon]
            out.append("O " + " ".join(str(field) for field in fields))
            last = max(last, valid + UNPACK_LAT + 2)
        out.append(f"E {last}")
        os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
        with open(path, "w") as handle:
            handle.write("\n".join(out) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=20_260_517)
    parser.add_argument("--random", type=int, default=20_000)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    self_check(rng)

    writer = Writer(rng)
    writer.reset(4)
    formats = [(D64, False), (D64, True), (D128, False), (D128, True)]

    # illegal integer conversions read no source and convert nothing, also before any conversion
    for op in INTEGER_OPS + INTEGER_OPS:
        writer.operation(D128, True, [], op=op, illegal=True, imm=(1 << 64) - 1 - rng.getrandbits(60))

    def batch(images, fmt, bid, gap_rate=0.2, op=None):
        for index in range(0, len(images), 3):
            writer.operation(fmt, bid, images[index:index + 3], op=op)
            if rng.random() < gap_rate:
                writer.idle(rng.randint(1, 3))

    # every declet in every position, both formats
    for fmt in (D64, D128):
        batch(exhaustive_declets(rng, fmt), fmt, False)

    # BID edges, sources in every lane of a three-source operation
    for fmt in (D64, D128):
        edges = bid_boundaries(fmt)
        for shift in range(3):
            batch(edges[shift:] + edges[:shift], fmt, True, op=OP["FMA"])

    # special values
    for fmt, bid in formats:
        batch(specials(rng, fmt, bid), fmt, bid, op=OP["FMA"])

    # decimal128 BID operations of one, two and three sources, back to back
    for count in range(600):
        op = rng.choice((OP["SQRT"], OP["ADD"], OP["QUANT"], OP["FMA"], OP["FMA"]))
        writer.operation(D128, True, [random_image(rng, D128, True) for _ in range(3)], op=op)
        if rng.random() < 0.1:
            writer.idle(1)

    # integer conversions
    signed_edges = [0, 1, (1 << 64) - 1, (1 << 63) - 1, 1 << 63, (1 << 63) + 1, 10 ** 18, (1 << 64) - 10 ** 18]
    for imm in signed_edges + [rng.getrandbits(64) >> rng.randrange(64) for _ in range(300)]:
        for op in INTEGER_OPS:
            fmt, bid = rng.choice(formats)
            writer.operation(fmt, bid, [], op=op, imm=imm)

    # binary64 sources: edges, every biased exponent, and random images
    b64_formats = [(D64, False), (D64, True)]
    b64_edges = [0, 1 << 63, 1, 0x000fffffffffffff, 0x0010000000000000, 0x001fffffffffffff,
                 0x3fe0000000000000, 0x3ff0000000000000, 0x4450000000000000, 0x4415af1d78b58c40,
                 0x7fefffffffffffff, 0x7ff0000000000000, 0xfff0000000000000, 0x7ff8000000000000,
                 0x7fffffffffffffff, 0x7ff0000000000001, 0xfff7ffffffffffff, 0x7ff8000000000000 | 10 ** 15,
                 0x7ff0000000000000 | (10 ** 15 - 1)]
    b64_images = list(b64_edges)
    for biased in range(2048):
        for trailing in (0, (1 << 52) - 1, rng.getrandbits(52)):
            b64_images.append((rng.getrandbits(1) << 63) | (biased << 52) | trailing)
    b64_images += [rng.getrandbits(64) for _ in range(2000)]
    for imm in b64_images:
        fmt, bid = rng.choice(b64_formats)
        writer.operation(fmt, bid, [], op=OP["CVT_FROM_B64"], imm=imm)
        if rng.random() < 0.1:
            writer.idle(rng.randint(1, 2))

    # illegal operations pass their control through
    for count in range(100):
        fmt, bid = rng.choice(formats)
        op = INTEGER_OPS[count % 2] if count < 20 else None
        writer.operation(fmt, bid, [], op=op, illegal=True)

    # random images on a fixed seed, with flushes and a reset under traffic
    for count in range(args.random):
        fmt, bid = rng.choice(formats)
        record = writer.operation(fmt, bid, [random_image(rng, fmt, bid) for _ in range(3)])
        if rng.random() < 0.03:
            writer.flush_at(record, rng.randrange(3), rng.random() < 0.5)
        if rng.random() < 0.15:
            writer.idle(rng.randint(1, 4))
        if count in (args.random // 3, 2 * args.random // 3):
            writer.reset(rng.randint(1, 3))

    writer.finish(args.out)
    print(f"gen_unpack_vectors: {writer.operations} operations written to {args.out}")


if __name__ == "__main__":
    main()
