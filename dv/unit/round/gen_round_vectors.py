#!/usr/bin/env python3
import argparse
import random
import struct
from decimal import (Context, Decimal, Inexact, InvalidOperation, Overflow, Underflow,
                     ROUND_CEILING, ROUND_DOWN, ROUND_FLOOR, ROUND_HALF_EVEN, ROUND_HALF_UP)
from fractions import Fraction

RND_DIGITS = 36

D64 = dict(p=16, qmin=-398, qmax=369, bias=398, ebits=10, width=64)
D128 = dict(p=34, qmin=-6176, qmax=6111, bias=6176, ebits=14, width=128)

RM_TIES_EVEN, RM_TIES_AWAY, RM_UP, RM_DOWN, RM_ZERO = range(5)
ROUNDING = {RM_TIES_EVEN: ROUND_HALF_EVEN, RM_TIES_AWAY: ROUND_HALF_UP, RM_UP: ROUND_CEILING,
            RM_DOWN: ROUND_FLOOR, RM_ZERO: ROUND_DOWN}

CLS_ZERO, CLS_FINITE, CLS_INF, CLS_QNAN, CLS_SNAN = range(5)
KIND_NONE, KIND_DEC, KIND_INT, KIND_PACKED, KIND_STATUS, KIND_BIN = range(6)

FLAG_INVALID, FLAG_DIVZERO, FLAG_OVERFLOW, FLAG_UNDERFLOW, FLAG_INEXACT = (1 << i for i in range(5))
ALL_FLAGS = 0x1f

CAUSE_NONE, CAUSE_INVALID, CAUSE_DIVZERO, CAUSE_OVERFLOW = 0, 1, 2, 3
CAUSE_UNDERFLOW, CAUSE_INEXACT, CAUSE_DATA, CAUSE_ILLEGAL = 4, 5, 6, 7
CAUSE_DATAPATH = 8


# binary64
B64_PREC, B64_EMIN, B64_EMAX, B64_BIAS = 53, -1022, 1023, 1023
B64_EXP_ONES = 0x7ff
B64_LARGEST = 0x7fefffffffffffff
BIN_N_BITS = 110


def fmt_of(rec):
    return D128 if rec["d128"] else D64


# DPD, from the decoding rules of IEEE 754-2008 section 3.5.2


def dpd_decode(declet):
    p, q, r, s, t, u, v, w, x, y = ((declet >> (9 - i)) & 1 for i in range(10))
    if not v:
        return 4 * p + 2 * q + r, 4 * s + 2 * t + u, 4 * w + 2 * x + y
    if (w, x) == (0, 0):
        return 4 * p + 2 * q + r, 4 * s + 2 * t + u, 8 + y
    if (w, x) == (0, 1):
        return 4 * p + 2 * q + r, 8 + u, 4 * s + 2 * t + y
    if (w, x) == (1, 0):
        return 8 + r, 4 * s + 2 * t + u, 4 * p + 2 * q + y
    if (s, t) == (0, 0):
        return 8 + r, 8 + u, 4 * p + 2 * q + y
    if (s, t) == (0, 1):
        return 8 + r, 4 * p + 2 * q + u, 8 + y
    if (s, t) == (1, 0):
        return 4 * p + 2 * q + r, 8 + u, 8 + y
    return 8 + r, 8 + u, 8 + y


def build_dpd_table():
    # the canonical declet of a value is the one with the unused bits clear, the smallest
    table = {}
    for declet in range(1024):
        hundreds, tens, units = dpd_decode(declet)
        value = 100 * hundreds + 10 * tens + units
        if value not in table or declet < table[value]:
            table[value] = declet
    assert len(table) == 1000
    return table


DPD_TABLE = build_dpd_table()


def dpd_trailing(value, declets):
    bits = 0
    for i in range(declets):
        bits |= DPD_TABLE[value % 1000] << (10 * i)
        value //= 1000
    assert value == 0
    return bits


def encode(fmt, bid, result):
    width, ebits, p = fmt["width"], fmt["ebits"], fmt["p"]
    trailing_bits = width - 6 - (ebits - 2)
    kind, sign = result[0], result[1]
    word = sign << (width - 1)
    if kind == "inf":
        return word | (0b11110 << (width - 6))
    if kind == "nan":
        signaling, payload = result[2], result[3]
        word |= (0b11111 << (width - 6)) | (signaling << (width - 7))
        if bid:
            return word | payload
        return word | dpd_trailing(payload, (p - 1) // 3)
    coef, exponent = result[2], result[3]
    biased = exponent + fmt["bias"]
    assert 0 <= coef < 10 ** p and 0 <= biased < (3 << (ebits - 2))
    if bid:
        if coef < (1 << (width - 1 - ebits)):
            return word | (biased << (width - 1 - ebits)) | coef
        low = width - 3 - ebits
        assert coef >> low == 0b100
        return word | (0b11 << (width - 3)) | (biased << low) | (coef & ((1 << low) - 1))
    lead = coef // 10 ** (p - 1)
    high = biased >> (ebits - 2)
    if lead < 8:
        combination = (high << 3) | lead
    else:
        combination = (0b11 << 3) | (high << 1) | (lead & 1)
    word |= combination << (width - 6)
    word |= (biased & ((1 << (ebits - 2)) - 1)) << trailing_bits
    return word | dpd_trailing(coef % 10 ** (p - 1), (p - 1) // 3)


def decode(fmt, bid, word):
    width, ebits, p = fmt["width"], fmt["ebits"], fmt["p"]
    trailing_bits = width - 6 - (ebits - 2)
    sign = word >> (width - 1)
    combination = (word >> (width - 6)) & 0x1f
    if combination == 0b11110:
        return ("inf", sign)
    if combination == 0b11111:
        signaling = (word >> (width - 7)) & 1
        trailing = word & ((1 << trailing_bits) - 1)
        return ("nan", sign, signaling, trailing if bid else dpd_value(trailing, (p - 1) // 3))
    if bid:
        if combination >> 3 == 0b11:
            low = width - 3 - ebits
            biased = (word >> low) & ((1 << ebits) - 1)
            coef = (0b100 << low) | (word & ((1 << low) - 1))
        else:
            biased = (word >> (width - 1 - ebits)) & ((1 << ebits) - 1)
            coef = word & ((1 << (width - 1 - ebits)) - 1)
        return ("fin", sign, coef, biased - fmt["bias"])
    if combination >> 3 == 0b11:
        high, lead = (combination >> 1) & 3, 8 + (combination & 1)
    else:
        high, lead = combination >> 3, combination & 7
    biased = (high << (ebits - 2)) | ((word >> trailing_bits) & ((1 << (ebits - 2)) - 1))
    trailing = dpd_value(word & ((1 << trailing_bits) - 1), (p - 1) // 3)
    return ("fin", sign, lead * 10 ** (p - 1) + trailing, biased - fmt["bias"])


def dpd_value(bits, declets):
    value = 0
    for i in reversed(range(declets)):
        hundreds, tens, units = dpd_decode((bits >> (10 * i)) & 0x3ff)
        value = value * 1000 + 100 * hundreds + 10 * tens + units
    return value


# reference rounding


def as_decimal(sign, coef, exponent, sticky):
    # a sticky bit stands for a nonzero digit below the last one
    if sticky:
        coef, exponent = coef * 10 + 1, exponent - 1
    return Decimal((sign, tuple(int(c) for c in str(coef)), exponent))


def closest_exponent(coef, exponent, pref, fmt):
    p, qmin, qmax = fmt["p"], fmt["qmin"], fmt["qmax"]
    if coef == 0:
        return min(max(pref, qmin), qmax)
    while coef % 10 == 0:
        coef //= 10
        exponent += 1
    digits = len(str(coef))
    fits = [q for q in range(exponent - (p - digits), exponent + 1) if qmin <= q <= qmax]
    assert fits
    return min(fits, key=lambda q: abs(q - pref))


def round_decimal(rec):
    """Return (result, raised flags, tiny) for a decimal record."""
    fmt = fmt_of(rec)
    p, qmin, qmax = fmt["p"], fmt["qmin"], fmt["qmax"]
    invalid = (("nan", 0, 0, 0), FLAG_INVALID, False)
    if rec["cls"] in (CLS_QNAN, CLS_SNAN):
        signaling = int(rec["cls"] == CLS_SNAN and rec["pass_through"])
        return ("nan", rec["sign"], signaling, rec["coef"] % 10 ** (p - 1)), 0, False
    if rec["cls"] == CLS_INF:
        return ("inf", rec["sign"]), 0, False
    zero = rec["cls"] == CLS_ZERO
    coef = 0 if zero else rec["coef"]
    sticky = rec["sticky"] and not zero
    sign, exponent, pref = rec["sign"], rec["exp"], rec["pref"]
    inexact_flag = 0 if rec["quiet_inexact"] else FLAG_INEXACT
    value = as_decimal(sign, coef, exponent, sticky)

    if rec["fixed"]:
        if not qmin <= pref <= qmax:
            return invalid
        ctx = Context(prec=p, rounding=ROUNDING[rec["rmode"]], Emin=-999999, Emax=999999, traps=[])
        quantized = value.quantize(Decimal((0, (1,), pref)), context=ctx)
        if ctx.flags[InvalidOperation]:
            return invalid
        _, digits, q = quantized.as_tuple()
        assert q == pref
        raised = inexact_flag if ctx.flags[Inexact] else 0
        return ("fin", sign, int("".join(map(str, digits))), pref), raised, False

    if coef == 0 and not sticky:
        return ("fin", sign, 0, closest_exponent(0, exponent, pref, fmt)), 0, False

    emin = qmin + p - 1
    ctx = Context(prec=p, rounding=ROUNDING[rec["rmode"]], Emin=emin, Emax=qmax + p - 1,
                  clamp=1, traps=[])
    rounded = ctx.create_decimal(value)
    tiny = value.adjusted() < emin
    assert ctx.flags[Underflow] == (tiny and ctx.flags[Inexact])
    if ctx.flags[Overflow]:
        if rounded.is_infinite():
            return ("inf", sign), FLAG_OVERFLOW | inexact_flag, tiny
        _, digits, q = rounded.as_tuple()
        return ("fin", sign, int("".join(map(str, digits))), q), FLAG_OVERFLOW | inexact_flag, tiny
    _, digits, q = rounded.as_tuple()
    result_coef = int("".join(map(str, digits)))
    if ctx.flags[Inexact]:
        raised = inexact_flag | (FLAG_UNDERFLOW if ctx.flags[Underflow] else 0)
        return ("fin", sign, result_coef, q), raised, tiny
    best = closest_exponent(result_coef, q, pref, fmt)
    if best >= q:
        result_coef //= 10 ** (best - q)
    else:
        result_coef *= 10 ** (q - best)
    return ("fin", sign, result_coef, best), 0, tiny


def floor_log2(value):
    exponent = value.numerator.bit_length() - value.denominator.bit_length()
    if value < Fraction(2) ** exponent:
        exponent -= 1
    assert Fraction(2) ** exponent <= value < Fraction(2) ** (exponent + 1)
    return exponent


def binary_value(rec):
    """Exact magnitude (N + phi) * 2^exp, with some phi in (0, 1) standing for the sticky bit."""
    phi = Fraction(1 + rec["coef"] % 997, 999) if rec["sticky"] else 0
    return (rec["coef"] + phi) * Fraction(2) ** rec["exp"]


def round_binary(rec):
    """Return (binary64 image, raised flags, tiny) for a binary64 record."""
    sign, rmode = rec["sign"], rec["rmode"]
    top = sign << 63
    if rec["cls"] in (CLS_QNAN, CLS_SNAN):
        return top | (B64_EXP_ONES << 52) | (1 << 51) | rec["coef"], 0, False
    if rec["cls"] == CLS_INF:
        return top | (B64_EXP_ONES << 52), 0, False
    if rec["cls"] == CLS_ZERO:
        return top, 0, False
    value = binary_value(rec)
    exponent = floor_log2(value)
    tiny = exponent < B64_EMIN
    quantum = max(exponent, B64_EMIN) - (B64_PREC - 1)
    scaled = value / Fraction(2) ** quantum
    significand = scaled.numerator // scaled.denominator
    rest = scaled - significand
    inexact = rest != 0
    if rmode == RM_TIES_EVEN:
        up = rest > Fraction(1, 2) or (rest == Fraction(1, 2) and significand % 2 == 1)
    elif rmode == RM_TIES_AWAY:
        up = rest >= Fraction(1, 2)
    elif rmode == RM_UP:
        up = inexact and not sign
    elif rmode == RM_DOWN:
        up = inexact and sign
    else:
        up = False
    significand += int(up)
    if significand == 1 << B64_PREC:
        significand >>= 1
        quantum += 1
    if quantum + B64_PREC - 1 > B64_EMAX:
        to_inf = (rmode in (RM_TIES_EVEN, RM_TIES_AWAY) or (rmode == RM_UP and not sign) or
                  (rmode == RM_DOWN and sign))
        image = top | ((B64_EXP_ONES << 52) if to_inf else B64_LARGEST)
        return image, FLAG_OVERFLOW | FLAG_INEXACT, tiny
    if significand >> (B64_PREC - 1):
        biased = quantum + B64_PREC - 1 + B64_BIAS
        image = top | (biased << 52) | (significand - (1 << 52))
    else:
        assert quantum == B64_EMIN - (B64_PREC - 1)
        image = top | significand
    raised = 0
    if inexact:
        raised = FLAG_INEXACT | (FLAG_UNDERFLOW if tiny else 0)
    if rmode == RM_TIES_EVEN:
        # the host's own conversion of the exact value rounds to nearest even as well
        host = float(-value if sign else value)
        assert struct.unpack("<Q", struct.pack("<d", host))[0] == image
    return image, raised, tiny


def convert_integer(rec):
    """Return (64-bit image, raised flags) of a to-integer conversion record."""
    unsigned = rec["int_unsigned"]
    invalid = (0 if unsigned else 1 << 63), FLAG_INVALID
    if rec["cls"] in (CLS_INF, CLS_QNAN, CLS_SNAN):
        return invalid
    zero = rec["cls"] == CLS_ZERO
    coef = 0 if zero else rec["coef"]
    sticky = rec["sticky"] and not zero
    if coef and rec["exp"] >= 0 and len(str(coef)) + rec["exp"] > 40:
        return invalid
    value = as_decimal(rec["sign"], coef, rec["exp"], sticky)
    ctx = Context(prec=120, rounding=ROUNDING[rec["rmode"]], Emin=-999999, Emax=999999, traps=[])
    integral = value.quantize(Decimal(1), context=ctx)
    assert not ctx.flags[InvalidOperation]
    number = int(integral)
    low, high = (0, (1 << 64) - 1) if unsigned else (-(1 << 63), (1 << 63) - 1)
    if not low <= number <= high:
        return invalid
    return number & ((1 << 64) - 1), FLAG_INEXACT if integral != value else 0


def packed_image(rec):
    digits = to_bcd(0 if rec["cls"] == CLS_ZERO else rec["coef"])
    if rec["packed_high"]:
        return digits >> (4 * 31)
    return ((digits & ((1 << (4 * 31)) - 1)) << 4) | (0xd if rec["sign"] else 0xc)


def digit_residue(coef):
    return sum(int(c) for c in str(coef)) % 9


def check_fails(rec):
    # the length rule reads no sticky bit of a zero-class record, which rounding ignores
    if rec["check_error"]:
        return True
    if not rec["check"]:
        return False
    length = len(str(rec["coef"])) if rec["coef"] else 0
    short = rec["sticky"] and rec["cls"] != CLS_ZERO and length <= fmt_of(rec)["p"]
    return digit_residue(rec["coef"]) != rec["residue"] or short


def reference(rec):
    """Expected data, flags, trap and cause of one record."""
    fmt = fmt_of(rec)
    raised, tiny = 0, False
    if rec["kind"] == KIND_DEC:
        result, raised, tiny = round_decimal(rec)
        if rec["pass_through"]:
            # an operand returned by copy, negate, abs, minimum or maximum raises nothing
            raised, tiny = 0, False
        data = encode(fmt, rec["bid"], result)
        assert decode(fmt, rec["bid"], data) == result
    elif rec["kind"] == KIND_INT and rec["fixed"]:
        data, raised = convert_integer(rec)
    elif rec["kind"] == KIND_BIN:
        data, raised, tiny = round_binary(rec)
    elif rec["kind"] in (KIND_INT, KIND_STATUS):
        data = rec["int_val"]
    elif rec["kind"] == KIND_PACKED:
        data = packed_image(rec)
    else:
        data = 0
    flags = rec["flags"] | raised
    enables = rec["enables"]
    hits = flags & enables
    if check_fails(rec):
        cause = CAUSE_DATAPATH
    elif rec["illegal"]:
        cause = CAUSE_ILLEGAL
    elif rec["data_exc"]:
        cause = CAUSE_DATA
    elif hits & FLAG_INVALID:
        cause = CAUSE_INVALID
    elif hits & FLAG_DIVZERO:
        cause = CAUSE_DIVZERO
    elif hits & FLAG_OVERFLOW:
        cause = CAUSE_OVERFLOW
    elif enables & FLAG_UNDERFLOW and (flags & FLAG_UNDERFLOW or tiny):
        cause = CAUSE_UNDERFLOW
    elif hits & FLAG_INEXACT:
        cause = CAUSE_INEXACT
    else:
        cause = CAUSE_NONE
    return data, flags, int(cause != CAUSE_NONE), cause


# records


def record(**fields):
    rec = dict(kind=KIND_DEC, d128=0, bid=0, rmode=RM_TIES_EVEN, sign=0, cls=CLS_FINITE, coef=0,
               sticky=0, exp=0, pref=0, fixed=0, quiet_inexact=0, pass_through=0, flags=0,
               data_exc=0, illegal=0, int_val=0, int_unsigned=0, packed_high=0, enables=0, check=0,
               residue=0, check_error=0)
    rec.update(fields)
    if rec["kind"] == KIND_INT and rec["fixed"]:
        # the integer value is formed in the last stage of the decimal128 timing class
        assert rec["d128"] and rec["pref"] == 0
    if rec["kind"] == KIND_PACKED:
        assert rec["fixed"] and rec["exp"] == 0 and rec["pref"] == 0 and not rec["sticky"]
        assert 0 <= rec["coef"] < 10 ** D128["p"]
    if rec["kind"] == KIND_BIN:
        # N has at least 54 bits, so the normal rounding position lies inside it
        assert not rec["d128"] and not rec["fixed"] and not rec["pass_through"]
        if rec["cls"] == CLS_FINITE:
            assert 1 << B64_PREC <= rec["coef"] < 1 << BIN_N_BITS
        elif rec["cls"] in (CLS_QNAN, CLS_SNAN):
            assert 0 <= rec["coef"] < 10 ** (D64["p"] - 1) and not rec["sticky"]
        else:
            assert not rec["sticky"]
    if rec["kind"] == KIND_DEC and rec["cls"] == CLS_FINITE:
        assert 0 <= rec["coef"] < 10 ** RND_DIGITS
        # a checked record may break the length rule, which is what vdf_round looks for
        assert not rec["sticky"] or rec["check"] or len(str(rec["coef"])) > fmt_of(rec)["p"]
    return rec


def to_bcd(value):
    bcd = 0
    for i, char in enumerate(reversed(str(value))):
        bcd |= int(char) << (4 * i)
    return bcd


def vector_line(rec):
    data, flags, trap, cause = reference(rec)
    fields = [rec["kind"], rec["d128"], rec["bid"], rec["rmode"], rec["sign"], rec["cls"]]
    text = "V " + " ".join(f"{v:x}" for v in fields)
    text += f" {to_bcd(rec['coef']):036x} {rec['sticky']:x}"
    text += f" {rec['exp'] & 0xffff:04x} {rec['pref'] & 0xffff:04x}"
    text += " " + " ".join(f"{rec[k]:x}" for k in ("fixed", "quiet_inexact", "pass_through"))
    text += f" {rec['flags']:02x} {rec['data_exc']:x} {rec['illegal']:x} {rec['int_val']:016x}"
    text += f" {rec['int_unsigned']:x} {rec['packed_high']:x}"
    text += f" {rec['enables']:02x} {data:032x} {flags:02x} {trap:x} {cause:x}"
    text += f" {rec['check']:x} {rec['residue']:x} {rec['check_error']:x}"
    return text


class Builder:

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.lines = []
        self.count = 0

    def add(self, **fields):
        self.lines.append(vector_line(record(**fields)))
        self.count += 1

    def directive(self, text):
        self.lines.append(text)

    def both_formats(self):
        for d128 in (0, 1):
            for bid in (0, 1):
                yield d128, bid, (D128 if d128 else D64)

    def random_digits(self, count):
        if count == 0:
            return 0
        return self.rng.randrange(10 ** (count - 1), 10 ** count)

    # directed groups

    def ties(self):
        for d128, bid, fmt in self.both_formats():
            p = fmt["p"]
            for rmode in ROUNDING:
                for sign in (0, 1):
                    for lsd in (4, 5, 9):
                        head = self.random_digits(p - 1) * 10 + lsd
                        for tail, sticky in ((5, 0), (5, 1), (4, 1), (6, 0), (0, 1), (9, 1),
                                             (49, 0), (50, 0), (51, 0), (50, 1)):
                            extra = 1 if tail < 10 else 2
                            coef = head * 10 ** extra + tail
                            if sticky and len(str(coef)) <= p:
                                continue
                            self.add(d128=d128, bid=bid, rmode=rmode, sign=sign, coef=coef,
                                     sticky=sticky, exp=self.rng.randrange(-50, 50), pref=-10)
                    nines = 10 ** (p + 1) - 5
                    self.add(d128=d128, bid=bid, rmode=rmode, sign=sign, coef=nines, exp=-3,
                             pref=0)

    def preferred(self):
        for d128, bid, fmt in self.both_formats():
            p = fmt["p"]
            for _ in range(40):
                digits = self.rng.randrange(1, p + 1)
                zeros = self.rng.randrange(0, RND_DIGITS - digits + 1)
                coef = self.random_digits(digits) * 10 ** zeros
                exponent = self.rng.randrange(-100, 100)
                for pref in (exponent + self.rng.randrange(1, 40), exponent - self.rng.randrange(1, 40),
                             exponent, exponent + zeros, exponent + zeros + 1,
                             exponent - (p - digits - zeros), exponent - (p - digits - zeros) - 1):
                    self.add(d128=d128, bid=bid, coef=coef, exp=exponent, pref=pref,
                             rmode=self.rng.randrange(5), sign=self.rng.randrange(2))
            for pref in (fmt["qmin"] - 5, -3, 0, 7, fmt["qmax"] + 9):
                for exponent in (fmt["qmin"] - 20, 0, fmt["qmax"] + 20):
                    self.add(d128=d128, bid=bid, cls=CLS_ZERO, exp=exponent, pref=pref,
                             sign=self.rng.randrange(2))
                    self.add(d128=d128, bid=bid, coef=0, exp=exponent, pref=pref,
                             sign=self.rng.randrange(2))

    def overflow(self):
        for d128, bid, fmt in self.both_formats():
            p, qmax = fmt["p"], fmt["qmax"]
            largest = 10 ** p - 1
            for rmode in ROUNDING:
                for sign in (0, 1):
                    cases = [
                        (largest, 0, qmax), (largest * 10 + 4, 0, qmax - 1),
                        (largest * 10 + 5, 0, qmax - 1), (largest * 10 + 1, 0, qmax - 1),
                        (largest * 10, 1, qmax - 1), (10 ** p, 0, qmax), (1, 0, qmax + p - 1),
                        (1, 0, qmax + p), (12, 0, qmax + p - 1), (largest, 0, qmax + 1),
                        (10 ** (p + 1) + 7, 0, qmax), (5, 0, 30000), (largest * 100 + 99, 1, qmax - 2),
                    ]
                    for coef, sticky, exponent in cases:
                        self.add(d128=d128, bid=bid, rmode=rmode, sign=sign, coef=coef,
                                 sticky=sticky, exp=exponent, pref=exponent)

    def clamping(self):
        for d128, bid, fmt in self.both_formats():
            p, qmax = fmt["p"], fmt["qmax"]
            for shift in range(0, p + 1):
                coef = self.random_digits(self.rng.randrange(1, 4))
                self.add(d128=d128, bid=bid, coef=coef, exp=qmax + shift, pref=qmax + shift + 3,
                         rmode=self.rng.randrange(5), sign=self.rng.randrange(2))
            self.add(d128=d128, bid=bid, coef=7 * 10 ** 20, exp=qmax - 10, pref=qmax + 50)

    def underflow(self):
        for d128, bid, fmt in self.both_formats():
            p, qmin = fmt["p"], fmt["qmin"]
            emin = qmin + p - 1
            largest = 10 ** p - 1
            for rmode in ROUNDING:
                for sign in (0, 1):
                    cases = [
                        (1, 0, qmin), (1, 0, qmin - 1), (10, 0, qmin - 1), (15, 0, qmin - 1),
                        (25, 0, qmin - 1), (5, 0, qmin - 1), (largest, 0, qmin - 1),
                        (largest * 10 + 9, 0, qmin - 2), (largest * 10 + 5, 0, qmin - 1),
                        (10 ** (p - 1), 0, qmin), (largest, 0, qmin), (10 ** p, 0, qmin - 1),
                        (10 ** p + 1, 0, qmin - 1), (10 ** p + 3, 1, qmin - 1),
                        (10 ** (p - 1) * 10 + 9, 1, emin - p), (12345, 0, qmin - 3),
                        (10 ** (p + 1) - 1, 1, qmin - 40), (5 * 10 ** p, 0, qmin - p - 1),
                        (5 * 10 ** p + 1, 0, qmin - p - 1), (7 * 10 ** (p + 1), 1, -30000),
                    ]
                    for coef, sticky, exponent in cases:
                        self.add(d128=d128, bid=bid, rmode=rmode, sign=sign, coef=coef,
                                 sticky=sticky, exp=exponent, pref=exponent + 2)
                    self.add(d128=d128, bid=bid, rmode=rmode, sign=sign, coef=1000, exp=qmin - 3,
                             pref=qmin - 5)

    def fixed_exponent(self):
        for d128, bid, fmt in self.both_formats():
            p, qmin, qmax = fmt["p"], fmt["qmin"], fmt["qmax"]
            for rmode in ROUNDING:
                for sign in (0, 1):
                    for _ in range(12):
                        digits = self.rng.randrange(1, RND_DIGITS + 1)
                        coef = self.random_digits(digits)
                        sticky = int(digits > p and self.rng.random() < 0.5)
                        exponent = self.rng.randrange(-60, 60)
                        pref = exponent + self.rng.randrange(-p - 3, digits + 3)
                        self.add(d128=d128, bid=bid, rmode=rmode, sign=sign, coef=coef,
                                 sticky=sticky, exp=exponent, pref=pref, fixed=1,
                                 quiet_inexact=self.rng.randrange(2))
                    # rounding carries into p+1 digits
                    self.add(d128=d128, bid=bid, rmode=rmode, sign=sign, coef=10 ** (p + 1) - 5,
                             exp=-1, pref=0, fixed=1)
                    self.add(d128=d128, bid=bid, rmode=rmode, sign=sign, coef=10 ** (p + 1) - 1,
                             sticky=1, exp=-1, pref=0, fixed=1)
                    self.add(d128=d128, bid=bid, rmode=rmode, sign=sign, coef=10 ** p - 1,
                             exp=0, pref=0, fixed=1)
                    self.add(d128=d128, bid=bid, rmode=rmode, sign=sign, coef=10 ** p,
                             exp=0, pref=0, fixed=1)
                    self.add(d128=d128, bid=bid, rmode=rmode, sign=sign, coef=12, exp=0,
                             pref=-(p - 1), fixed=1)
                    self.add(d128=d128, bid=bid, rmode=rmode, sign=sign, coef=12, exp=0,
                             pref=-(p - 2), fixed=1)
                    self.add(d128=d128, bid=bid, rmode=rmode, sign=sign, coef=5, exp=-1, pref=0,
                             fixed=1, quiet_inexact=1)
                    self.add(d128=d128, bid=bid, rmode=rmode, sign=sign, coef=123, exp=-400,
                             pref=0, fixed=1)
            for pref in (qmin - 1, qmin, qmax, qmax + 1, -40000 // 2):
                self.add(d128=d128, bid=bid, coef=1, exp=0, pref=pref, fixed=1)
                self.add(d128=d128, bid=bid, cls=CLS_ZERO, exp=0, pref=pref, fixed=1, sign=1)

    def specials(self):
        for d128, bid, fmt in self.both_formats():
            p = fmt["p"]
            for cls in (CLS_QNAN, CLS_SNAN):
                for keep in (0, 1):
                    for payload in (0, 1, 10 ** (p - 1) - 1, 10 ** (p - 1), 10 ** p + 12345,
                                    10 ** RND_DIGITS - 1, self.random_digits(self.rng.randrange(1, 37))):
                        self.add(d128=d128, bid=bid, cls=cls, coef=payload, pass_through=keep,
                                 sign=self.rng.randrange(2),
                                 flags=FLAG_INVALID if cls == CLS_SNAN and not keep else 0,
                                 enables=self.rng.randrange(32), exp=self.rng.randrange(-99, 99))
            for sign in (0, 1):
                self.add(d128=d128, bid=bid, cls=CLS_INF, sign=sign, coef=self.random_digits(5),
                         exp=77, flags=self.rng.choice((0, FLAG_DIVZERO)))

    def passthrough(self):
        for d128 in (0, 1):
            for kind in (KIND_NONE, KIND_INT, KIND_STATUS):
                for _ in range(6):
                    self.add(kind=kind, d128=d128, bid=self.rng.randrange(2),
                             int_val=self.rng.getrandbits(64), flags=self.rng.randrange(32),
                             enables=self.rng.randrange(32), illegal=int(kind == KIND_NONE),
                             data_exc=self.rng.randrange(2) if kind != KIND_NONE else 0,
                             coef=self.random_digits(self.rng.randrange(0, 37)))

    # conversions

    def integer_record(self, **fields):
        rec = dict(kind=KIND_INT, d128=1, fixed=1, pref=0, bid=self.rng.randrange(2),
                   rmode=self.rng.randrange(5), sign=self.rng.randrange(2),
                   int_unsigned=self.rng.randrange(2), enables=self.rng.choice((0, 0, 0x1f, 0x10, 1)))
        rec.update(fields)
        return rec

    def integers(self):
        edges = [(1 << 63) - 1, 1 << 63, (1 << 63) + 1, (1 << 64) - 1, 1 << 64, 0, 1, 9, 10]
        for value in edges:
            for shift in (0, 1, 2, 5):
                for rmode in ROUNDING:
                    for sign in (0, 1):
                        for unsigned in (0, 1):
                            for tail, sticky in ((0, 0), (5, 0), (4, 0), (6, 0), (5, 1), (0, 1)):
                                coef = (value * 10 + tail) * 10 ** shift
                                if len(str(coef)) > RND_DIGITS:
                                    continue
                                self.add(**self.integer_record(
                                    coef=coef, exp=-1 - shift, rmode=rmode, sign=sign,
                                    int_unsigned=unsigned,
                                    sticky=int(sticky and len(str(coef)) > D128["p"]),
                                    cls=CLS_FINITE if coef else CLS_ZERO))
        for _ in range(600):
            digits = self.rng.randrange(1, 37)
            coef = self.random_digits(digits)
            exponent = self.rng.choice((self.rng.randrange(-40, 21), self.rng.randrange(-6200, 6200),
                                        -digits + self.rng.randrange(-3, 22)))
            self.add(**self.integer_record(coef=coef, exp=exponent,
                                           sticky=int(digits > D128["p"] and self.rng.random() < 0.3)))
        for exponent in (0, 3, 19, 20, 21, 34, 6111, -1, -34, -35, -36, -40, -6176, -9000):
            for cls in (CLS_ZERO, CLS_FINITE):
                self.add(**self.integer_record(cls=cls, coef=1 if cls == CLS_FINITE else 0,
                                               exp=exponent))
        for cls in (CLS_INF, CLS_QNAN, CLS_SNAN):
            for unsigned in (0, 1):
                self.add(**self.integer_record(cls=cls, coef=self.random_digits(5),
                                               int_unsigned=unsigned, enables=self.rng.randrange(32)))

    def packed(self):
        for d128 in (0, 1):
            for high in (0, 1):
                for digits in list(range(0, 35)) + [16, 31, 32, 34, 34, 34]:
                    coef = self.random_digits(digits)
                    self.add(kind=KIND_PACKED, d128=d128, bid=self.rng.randrange(2), fixed=1,
                             packed_high=high, sign=self.rng.randrange(2), coef=coef,
                             cls=CLS_FINITE if coef else CLS_ZERO, rmode=self.rng.randrange(5),
                             enables=self.rng.randrange(32))
                # a NaN or infinity reaches vdf_round as a positive zero with invalid
                for enables in (0, 1, 0x1f):
                    self.add(kind=KIND_PACKED, d128=d128, fixed=1, packed_high=high, cls=CLS_ZERO,
                             flags=FLAG_INVALID, enables=enables)

    def traps(self):
        for d128, bid, fmt in self.both_formats():
            p, qmin, qmax = fmt["p"], fmt["qmin"], fmt["qmax"]
            sources = [
                dict(coef=10 ** p + 1, exp=0),                          # inexact
                dict(coef=10 ** p - 1, exp=qmax + 1),                   # overflow
                dict(coef=10 ** p + 1, exp=qmin - 3),                   # underflow
                dict(coef=1, exp=qmin),                                 # tiny and exact
                dict(coef=10 ** (p + 1) - 1, exp=-1, pref=0, fixed=1),  # invalid
                dict(coef=123, exp=0, flags=FLAG_DIVZERO),              # division by zero
                dict(coef=10 ** p + 1, exp=0, flags=FLAG_INVALID),
                dict(coef=42, exp=0),
            ]
            sources.append(dict(coef=7, exp=qmin, pass_through=1, sign=1))
            sources.append(dict(coef=10 ** p - 1, exp=qmin + 1, pass_through=1))
            for source in sources:
                for enable in range(6):
                    enables = (1 << enable) if enable < 5 else ALL_FLAGS
                    for illegal, data_exc in ((0, 0), (0, 1), (1, 0), (1, 1)):
                        fields = dict(d128=d128, bid=bid, enables=enables, illegal=illegal,
                                      data_exc=data_exc, pref=source.get("exp", 0))
                        fields.update(source)
                        self.add(**fields)

    # datapath check, generated last so that its draws leave the other records as they were

    def datapath(self):
        for d128, bid, fmt in self.both_formats():
            p = fmt["p"]
            coefs = [1234567890123456, 10 ** p - 1, 10 ** (p + 1) + 7, 10 ** (p + 2) - 3, 9, 5]
            for coef in coefs:
                sticky = int(len(str(coef)) > p)
                right = digit_residue(coef)
                for residue in (right, (right + 1) % 9, (right + 8) % 9, 9, 15):
                    for enables in (0, FLAG_INEXACT, ALL_FLAGS):
                        self.add(d128=d128, bid=bid, coef=coef, sticky=sticky, exp=-3, pref=-3,
                                 enables=enables, check=1, residue=residue)
            # the length rule at p and p+1 digits, and a zero-class record
            for length, zero in ((p - 1, 0), (p, 0), (p + 1, 0), (p + 2, 0), (1, 0), (0, 1)):
                coef = 0 if zero else 10 ** length - 1
                for check in (0, 1):
                    if check == 0 and length <= p:
                        continue
                    self.add(d128=d128, bid=bid, coef=coef, sticky=1,
                             cls=CLS_ZERO if zero else CLS_FINITE, exp=5, pref=5,
                             enables=ALL_FLAGS, check=check, residue=digit_residue(coef))
            # a failed pipe, ahead of every other cause
            for source in (dict(coef=10 ** p + 1, exp=0, enables=FLAG_INEXACT),
                           dict(coef=10 ** p + 1, exp=0, flags=FLAG_INVALID, enables=ALL_FLAGS),
                           dict(coef=42, exp=0, illegal=1), dict(coef=42, exp=0, data_exc=1),
                           dict(coef=42, exp=0, illegal=1, data_exc=1, flags=FLAG_INVALID,
                                enables=ALL_FLAGS),
                           dict(coef=10 ** p - 1, exp=fmt["qmax"] + 1, enables=FLAG_OVERFLOW),
                           dict(cls=CLS_QNAN, coef=77), dict(cls=CLS_SNAN, coef=5, enables=1),
                           dict(cls=CLS_INF), dict(cls=CLS_ZERO, coef=0, exp=7, pref=7)):
                for check_error in (0, 1):
                    fields = dict(d128=d128, bid=bid, pref=source.get("exp", 0),
                                  check_error=check_error)
                    fields.update(source)
                    self.add(**fields)
        # integer, status and packed records
        for check_error in (0, 1):
            for enables in (0, ALL_FLAGS):
                self.add(kind=KIND_INT, int_val=0x4, enables=enables, illegal=check_error,
                         check_error=check_error)
                self.add(kind=KIND_INT, int_val=0x1, check_error=check_error)
                self.add(kind=KIND_STATUS, int_val=0x0000007f0f071f1f, check_error=check_error)
                self.add(**self.integer_record(coef=12345678901234567890, exp=-1, rmode=RM_TIES_EVEN,
                                               sign=0, int_unsigned=0, enables=enables,
                                               check_error=check_error))
                self.add(kind=KIND_PACKED, d128=1, fixed=1, coef=1234567, enables=enables,
                         check_error=check_error)
                for coef, unbiased in ((0x1fffffffffffff << 3, 0), ((1 << 60) + 1, -1070),
                                       ((1 << 54) | 1, 1030)):
                    self.add_binary(coef, 1, unbiased, rmode=RM_TIES_EVEN, sign=0, enables=enables,
                                    check_error=check_error)
        # failed and passed records back to back in both formats
        self.directive("G 4")
        for d128, wrong in ((0, 1), (0, 0), (1, 1), (0, 0), (1, 0), (1, 1), (0, 1), (1, 0)):
            coef = 10 ** (D128["p"] if d128 else D64["p"]) + 12345
            self.add(d128=d128, coef=coef, sticky=1, exp=-2, pref=-2, enables=FLAG_INEXACT,
                     check=1, residue=(digit_residue(coef) + wrong) % 9)

    # binary64 results

    def binary_record(self, **fields):
        rec = dict(kind=KIND_BIN, d128=0, bid=0, rmode=self.rng.randrange(5),
                   sign=self.rng.randrange(2),
                   enables=self.rng.choice((0, 0, ALL_FLAGS, FLAG_UNDERFLOW, FLAG_INEXACT,
                                            FLAG_OVERFLOW)))
        rec.update(fields)
        return rec

    def add_binary(self, coef, sticky, unbiased, **fields):
        # exp places the leading one of N at the unbiased binary exponent asked for
        self.add(**self.binary_record(coef=coef, sticky=sticky,
                                      exp=unbiased - (coef.bit_length() - 1), **fields))

    def random_binary_coef(self, bits=None):
        rng = self.rng
        if bits is None:
            bits = rng.randrange(B64_PREC + 1, BIN_N_BITS + 1)
        coef = rng.getrandbits(bits) | (1 << (bits - 1))
        low = bits - B64_PREC
        if rng.random() < 0.4:
            # runs of ones or zeros around the rounding position
            pattern = rng.choice(((1 << low) - 1, 1 << (low - 1), (1 << (low - 1)) - 1, 0,
                                  (1 << (low - 1)) + 1))
            coef = (coef >> low << low) | pattern
        if rng.random() < 0.2:
            coef |= ((1 << (B64_PREC - 1)) - 1) << low
        return coef

    def binary_directed(self):
        for rmode in ROUNDING:
            for sign in (0, 1):
                for bits in (54, 55, 56, 64, 80, 100, 109, 110):
                    low = bits - B64_PREC
                    for lsb in (0, 1):
                        head = self.rng.getrandbits(B64_PREC - 2) << 1 | lsb | 1 << (B64_PREC - 1)
                        half = 1 << (low - 1)
                        for tail, sticky in ((0, 0), (0, 1), (half, 0), (half, 1), (half - 1, 0),
                                             (half - 1, 1), (half + 1, 0), ((1 << low) - 1, 1)):
                            self.add_binary((head << low) | tail, sticky,
                                            self.rng.randrange(-1022, 1024), rmode=rmode, sign=sign)
                    # carry into the next binade
                    for sticky in (0, 1):
                        ones = (1 << bits) - 1
                        self.add_binary(ones, sticky, self.rng.randrange(-1022, 1023), rmode=rmode,
                                        sign=sign)
                        self.add_binary(ones, sticky, -1023, rmode=rmode, sign=sign)
                    # subnormal positions, up to and above the top of N
                    for unbiased in (-1023, -1030, -1060, -1073, -1074, -1075, -1076, -1100):
                        for sticky in (0, 1):
                            self.add_binary(self.random_binary_coef(bits), sticky, unbiased,
                                            rmode=rmode, sign=sign)
                    # largest values and overflow
                    for unbiased in (1023, 1024, 1030):
                        for sticky in (0, 1):
                            top = ((1 << B64_PREC) - 1) << low
                            for tail in (0, 1 << (low - 1), (1 << low) - 1):
                                self.add_binary(top | tail, sticky, unbiased, rmode=rmode,
                                                sign=sign)
                self.add_binary(1 << 60, 0, -1075, rmode=rmode, sign=sign)
                self.add_binary(1 << 60, 1, -1075, rmode=rmode, sign=sign)
                self.add_binary(1 << 60, 0, -1022, rmode=rmode, sign=sign)
                self.add_binary(((1 << 52) - 1) << 8, 0, -1023, rmode=rmode, sign=sign,
                                enables=FLAG_UNDERFLOW)
                self.add_binary((1 << 54) - 2, 0, -1023, rmode=rmode, sign=sign,
                                enables=FLAG_UNDERFLOW)
                self.add_binary(3 << 100, 0, -1074, rmode=rmode, sign=sign, enables=ALL_FLAGS)
                # exponents far outside what vdf_bin hands over
                for exponent in (-32768, -30000, -2000, 1200, 30000, 32767):
                    self.add(**self.binary_record(coef=self.random_binary_coef(),
                                                  sticky=self.rng.randrange(2), exp=exponent,
                                                  rmode=rmode, sign=sign))
        for sign in (0, 1):
            for enables in (0, ALL_FLAGS, FLAG_INVALID):
                self.add(**self.binary_record(cls=CLS_ZERO, sign=sign, enables=enables,
                                              exp=self.rng.randrange(-1400, 1200)))
                self.add(**self.binary_record(cls=CLS_INF, sign=sign, enables=enables,
                                              exp=self.rng.randrange(-1400, 1200)))
                for cls in (CLS_QNAN, CLS_SNAN):
                    for payload in (0, 1, 10 ** 15 - 1, 1 << 49, self.rng.randrange(10 ** 15)):
                        self.add(**self.binary_record(cls=cls, sign=sign, coef=payload,
                                                      enables=enables,
                                                      flags=FLAG_INVALID if cls == CLS_SNAN else 0))

    def random_binary(self):
        rng = self.rng
        roll = rng.random()
        if roll < 0.04:
            cls = rng.choice((CLS_ZERO, CLS_INF, CLS_QNAN, CLS_SNAN))
            payload = rng.randrange(10 ** 15) if cls in (CLS_QNAN, CLS_SNAN) else 0
            return self.binary_record(cls=cls, coef=payload, enables=rng.randrange(32),
                                      flags=FLAG_INVALID if cls == CLS_SNAN else 0)
        coef = self.random_binary_coef()
        unbiased = rng.choice((rng.randrange(-1022, 1024), rng.randrange(-1080, -1015),
                               rng.randrange(1018, 1030), rng.randrange(-1200, 1100)))
        return self.binary_record(coef=coef, sticky=rng.randrange(2),
                                  exp=unbiased - (coef.bit_length() - 1), enables=rng.randrange(32))

    def binary_stream(self, count):
        for _ in range(count):
            self.add(**self.random_binary())

    # Every mix of a binary64 result with the other timing classes, entered as early as its exit
    # allows: w is a decimal128 BID result, i a to-integer conversion, d a decimal64 result and b a
    # binary64 result.
    def binary_back_to_back(self):
        makers = {
            "b": self.random_binary,
            "i": lambda: self.integer_record(coef=self.random_digits(self.rng.randrange(1, 30)),
                                             exp=self.rng.randrange(-30, 5)),
            "w": lambda: self.decimal_record(1, 1),
            "d": lambda: self.decimal_record(0, self.rng.randrange(2)),
        }
        for pattern in ("wb", "ib", "bb", "bbbb", "bw", "bi", "bd", "db", "bdb", "wbwb", "ibib",
                        "bdw", "bwd", "dwb", "bbdd", "wib", "iwbd", "bdbdbd", "bwbwbw"):
            for _ in range(3):
                self.directive("G 5")
                for symbol in pattern:
                    self.add(**makers[symbol]())

    # A flush that names the record ahead of a binary64 result, in each cycle from its entry to its
    # exit, and one that names the binary64 result itself. G n idles n + 1 cycles.
    def binary_flushes(self):
        for distance in range(0, 5):
            for own in (0, 1):
                for _ in range(4):
                    self.directive("G 5")
                    self.add(**self.random_record())
                    if distance == 0 and not own:
                        self.directive("F 0")
                        self.add(**self.random_binary())
                        continue
                    self.add(**self.random_binary())
                    if distance >= 2:
                        self.directive(f"G {distance - 2}")
                    self.directive("F 0" if own else "F 1")
                    self.add(**self.random_record())

    def decimal_record(self, d128, bid):
        fields = self.random_record()
        while fields.get("kind", KIND_DEC) != KIND_DEC or fields["d128"] != d128:
            fields = self.random_record()
        fields["bid"] = bid
        return fields

    # random records

    def random_record(self):
        rng = self.rng
        d128 = rng.randrange(2)
        fmt = D128 if d128 else D64
        p, qmin, qmax = fmt["p"], fmt["qmin"], fmt["qmax"]
        roll = rng.random()
        if roll < 0.05:
            return self.random_binary()
        roll = rng.random()
        if roll < 0.04:
            kind = rng.choice((KIND_NONE, KIND_INT, KIND_STATUS))
            return dict(kind=kind, d128=d128, bid=rng.randrange(2), int_val=rng.getrandbits(64),
                        flags=rng.randrange(32), enables=rng.randrange(32),
                        illegal=int(kind == KIND_NONE))
        if roll < 0.06:
            digits = rng.randrange(0, 35)
            return dict(kind=KIND_PACKED, d128=d128, bid=rng.randrange(2), fixed=1,
                        packed_high=rng.randrange(2), sign=rng.randrange(2),
                        coef=self.random_digits(digits), cls=CLS_FINITE if digits else CLS_ZERO,
                        enables=rng.randrange(32), data_exc=int(rng.random() < 0.05))
        if roll < 0.09:
            digits = rng.randrange(0, 35)
            return self.integer_record(coef=self.random_digits(digits),
                                       cls=CLS_FINITE if digits else CLS_ZERO,
                                       exp=rng.randrange(-30, 20), enables=rng.randrange(32))
        cls = rng.choices((CLS_FINITE, CLS_ZERO, CLS_INF, CLS_QNAN, CLS_SNAN),
                          (90, 3, 2, 3, 2))[0]
        digits = rng.randrange(0, RND_DIGITS + 1)
        coef = self.random_digits(digits)
        if coef and rng.random() < 0.3:
            zeros = rng.randrange(0, RND_DIGITS - digits + 1)
            coef = (coef // 10 ** min(zeros, digits - 1)) * 10 ** min(zeros, digits - 1)
        sticky = int(digits > p and rng.random() < 0.3)
        centre = rng.choice((0, qmin, qmax, qmin - p, qmax + p, rng.randrange(qmin, qmax)))
        exponent = centre + rng.randrange(-40, 40)
        fixed = int(rng.random() < 0.15)
        pref = exponent + rng.randrange(-40, 40) if rng.random() < 0.9 else rng.randrange(-7000, 7000)
        return dict(d128=d128, bid=rng.randrange(2), rmode=rng.randrange(5), sign=rng.randrange(2),
                    cls=cls, coef=coef, sticky=sticky, exp=exponent, pref=pref, fixed=fixed,
                    quiet_inexact=int(rng.random() < 0.1), pass_through=int(rng.random() < 0.2),
                    flags=rng.choice((0, 0, 0, rng.randrange(32))), enables=rng.randrange(32),
                    data_exc=int(rng.random() < 0.02), illegal=int(rng.random() < 0.02))

    def random_stream(self, count):
        for _ in range(count):
            self.add(**self.random_record())

    def back_to_back(self):
        for pattern in ((0, 0, 0, 0), (1, 1, 1, 1), (0, 1, 0, 1, 0, 1), (1, 0, 1, 0, 1, 0),
                        (1, 1, 0, 0, 1, 0, 0, 1)):
            self.directive("G 4")
            for d128 in pattern:
                fields = self.random_record()
                while fields.get("kind", KIND_DEC) != KIND_DEC or fields["d128"] != d128:
                    fields = self.random_record()
                self.add(**fields)

    def flushes(self):
        for distance in range(0, 6):
            for _ in range(3):
                self.directive("G 3")
                for _ in range(6):
                    self.add(**self.random_record())
                self.directive(f"F {distance}")
                for _ in range(4):
                    self.add(**self.random_record())

    def resets(self):
        for _ in range(3):
            for _ in range(5):
                self.add(**self.random_record())
            self.directive("R 2")
            for _ in range(5):
                self.add(**self.random_record())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=20000)
    parser.add_argument("--binary", type=int, default=6000)
    args = parser.parse_args()

    builder = Builder(args.seed)
    builder.ties()
    builder.preferred()
    builder.overflow()
    builder.clamping()
    builder.underflow()
    builder.fixed_exponent()
    builder.specials()
    builder.passthrough()
    builder.traps()
    builder.integers()
    builder.packed()
    builder.back_to_back()
    builder.binary_directed()
    builder.binary_stream(args.binary)
    builder.binary_back_to_back()
    builder.binary_flushes()
    builder.flushes()
    builder.resets()
    builder.random_stream(args.random)
    builder.datapath()
    with open(args.out, "w") as handle:
        handle.write("\n".join(builder.lines) + "\n")
    print(f"{builder.count} records written to {args.out}")


if __name__ == "__main__":
    main()
