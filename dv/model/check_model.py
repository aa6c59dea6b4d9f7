#!/usr/bin/env python3
"""Expected values come from Python's decimal module, with operands read and
written by a codec taken from IEEE 754-2008, section 3.5, that shares no code
with the C model. Where the module departs from the interface manual, the
expected value is built here instead.

* NaN results. The module drops a payload longer than p-1 digits and raises
  invalid for fma(0, inf, qNaN). NaN results follow the manual's rule (first
  signaling NaN, else first quiet NaN, payload trimmed to its low p-1 digits),
  and fma(0, inf, qNaN) returns the quiet NaN without invalid.
* Remainder. The module raises invalid when the integer quotient has more
  than p digits, so the IEEE remainder is computed with integers.
* Square root, exp, ln, log10 and 10^x. The module rounds square root
  half-even in every context, and its exp, ln and log10 are correctly rounded
  only under roundTiesToEven, where they are compared directly. In the other
  directions, and for 10^x in all of them, the value is computed at 3p+10
  digits and both ends of its error interval are rounded. A case whose ends
  round differently is counted as skipped. Tiny arguments of exp and 10^x are
  bracketed by 1 + y and 1 + y + y^2 instead.
* Exact elementary results take exponent 0 where the coefficient allows, as
  the module does for exp, ln and log10. IEEE 754-2008, section 9.1, leaves
  this choice to the language.
* Rescale. The module accepts exponents up to Emax, while the manual limits
  the target to the quantum range (decimal64 -398 to 369).
* Tininess for the underflow trap. An exact tiny result is taken from the
  module's Subnormal signal. Quantize, rescale, round-to-integral, minimum,
  maximum and the sign operations never count as tiny.
* Infinite operands of rescale raise invalid, and x / inf gives a zero with
  the smallest exponent, as the module does.
* Binary64 to decimal64. The module drops NaN payloads and raises no invalid
  for a signaling NaN, so NaN results follow the manual's rule instead.
* Decimal64 to binary64. The exact value is taken as a fraction and rounded
  here in each direction.
* Both binary64 conversions of a finite nonzero source are checked a second
  time against exact fractions. The binary64 side takes the two neighbours of
  the value from float() and nextafter, and the decimal64 side divides at the
  16-digit quantum with integers, so neither shares code with the expected
  values above. The tables and examples of the manual are checked as written,
  with the sources of the rounding-boundary search in every direction.
"""

import argparse
import ctypes
import math
import os
import random
import struct
import subprocess
import sys
import time
from decimal import (
    ROUND_CEILING,
    ROUND_DOWN,
    ROUND_FLOOR,
    ROUND_HALF_EVEN,
    ROUND_HALF_UP,
    Context,
    Decimal,
    DivisionByZero,
    Inexact,
    InvalidOperation,
    Overflow,
    Subnormal,
    Underflow,
)
from fractions import Fraction

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL_SOURCES = ["vdf_num.c", "vdf_codec.c", "vdf_ops.c", "vdf_elem.c"]

ROUNDINGS = [ROUND_HALF_EVEN, ROUND_HALF_UP, ROUND_CEILING, ROUND_FLOOR, ROUND_DOWN]
SR_MASK = 0x0000_007F_0F07_1F1F
QNAN_DEFAULT = ("N", 0, 0, False)

F_INVALID, F_DIVZERO, F_OVERFLOW, F_UNDERFLOW, F_INEXACT = 1, 2, 4, 8, 16

B64_FRAC = (1 << 52) - 1
B64_QUIET = 1 << 51
B64_INF = 0x7FF << 52
B64_MAX = B64_INF - 1
B64_ALL = (1 << 64) - 1


class Fmt:
    def __init__(self, index):
        self.index = index
        self.wide = index >= 2
        self.bid = index & 1 == 1
        self.p = 34 if self.wide else 16
        self.emax = 6144 if self.wide else 384
        self.emin = 1 - self.emax
        self.bias = 6176 if self.wide else 398
        self.qmin = self.emin - self.p + 1
        self.qmax = self.emax - self.p + 1
        self.width = 128 if self.wide else 64
        self.w = 12 if self.wide else 8
        self.t = self.width - 6 - self.w

    def context(self, rounding, prec=None):
        return Context(prec=prec or self.p, Emax=self.emax, Emin=self.emin, clamp=1,
                       rounding=rounding, traps=[])


FORMATS = [Fmt(i) for i in range(4)]

# declet templates of IEEE 754-2008 table 3.4, digits abcd efgh ijkm
DPD_TEMPLATES = {
    (0, 0, 0): "bcdfgh0jkm",
    (0, 0, 1): "bcdfgh100m",
    (0, 1, 0): "bcdjkh101m",
    (1, 0, 0): "jkdfgh110m",
    (1, 1, 0): "jkd00h111m",
    (1, 0, 1): "fgd01h111m",
    (0, 1, 1): "bcd10h111m",
    (1, 1, 1): "00d11h111m",
}


def dpd_encode_digits(d2, d1, d0):
    bits = {}
    for names, digit in (("abcd", d2), ("efgh", d1), ("ijkm", d0)):
        for k, name in enumerate(names):
            bits[name] = (digit >> (3 - k)) & 1
    template = DPD_TEMPLATES[(bits["a"], bits["e"], bits["i"])]
    value = 0
    for ch in template:
        value = value * 2 + (int(ch) if ch in "01" else bits[ch])
    return value


DPD_ENCODE = [dpd_encode_digits(n // 100, n // 10 % 10, n % 10) for n in range(1000)]
DPD_DECODE = {}
for number, declet in enumerate(DPD_ENCODE):
    DPD_DECODE[declet] = number
NONCANONICAL_DECLETS = [d for d in range(1024) if d not in DPD_DECODE]
for declet in NONCANONICAL_DECLETS:
    # the two leading bits are ignored when all three digits are large
    DPD_DECODE[declet] = DPD_DECODE[declet & 0x0FF]
assert len(NONCANONICAL_DECLETS) == 24


def declets_value(trailing, count):
    value = 0
    for k in reversed(range(count)):
        value = value * 1000 + DPD_DECODE[(trailing >> (10 * k)) & 0x3FF]
    return value


def value_declets(value, count):
    trailing = 0
    for k in range(count):
        trailing |= DPD_ENCODE[(value // 10 ** (3 * k)) % 1000] << (10 * k)
    return trailing


def decode(fmt, image):
    """('F', sign, coef, exp), ('I', sign) or ('N', sign, payload, signaling)."""
    image &= (1 << fmt.width) - 1
    sign = image >> (fmt.width - 1)
    comb = (image >> (fmt.width - 6)) & 0x1F
    trailing = image & ((1 << fmt.t) - 1)
    if comb == 0x1E:
        return ("I", sign)
    if comb == 0x1F:
        signaling = (image >> (fmt.width - 7)) & 1 == 1
        if fmt.bid:
            payload = trailing if trailing < 10 ** (fmt.p - 1) else 0
        else:
            payload = declets_value(trailing, fmt.t // 10)
        return ("N", sign, payload, signaling)
    if fmt.bid:
        if comb >> 3 == 3:
            expo = (image >> (fmt.t + 1)) & ((1 << (fmt.w + 2)) - 1)
            coef = (0b100 << (fmt.t + 1)) | (image & ((1 << (fmt.t + 1)) - 1))
        else:
            expo = (image >> (fmt.t + 3)) & ((1 << (fmt.w + 2)) - 1)
            coef = image & ((1 << (fmt.t + 3)) - 1)
        if coef >= 10 ** fmt.p:
            coef = 0
    else:
        if comb >> 3 == 3:
            top, lead = (comb >> 1) & 3, 8 + (comb & 1)
        else:
            top, lead = comb >> 3, comb & 7
        expo = (top << fmt.w) | ((image >> fmt.t) & ((1 << fmt.w) - 1))
        coef = lead * 10 ** (fmt.p - 1) + declets_value(trailing, fmt.t // 10)
    return ("F", sign, coef, expo - fmt.bias)


def encode(fmt, value):
    kind, sign = value[0], value[1]
    image = sign << (fmt.width - 1)
    if kind == "I":
        return image | 0x1E << (fmt.width - 6)
    if kind == "N":
        payload = value[2] % 10 ** (fmt.p - 1)
        image |= 0x1F << (fmt.width - 6)
        if value[3]:
            image |= 1 << (fmt.width - 7)
        return image | (payload if fmt.bid else value_declets(payload, fmt.t // 10))
    coef, exp = value[2], value[3]
    assert coef < 10 ** fmt.p and fmt.qmin <= exp <= fmt.qmax, value
    expo = exp + fmt.bias
    if fmt.bid:
        if coef < 1 << (fmt.t + 3):
            return image | expo << (fmt.t + 3) | coef
        return image | 3 << (fmt.width - 3) | expo << (fmt.t + 1) | (coef & ((1 << (fmt.t + 1)) - 1))
    lead = coef // 10 ** (fmt.p - 1)
    if lead >= 8:
        comb = 0x18 | (expo >> fmt.w) << 1 | (lead & 1)
    else:
        comb = (expo >> fmt.w) << 3 | lead
    image |= comb << (fmt.width - 6) | (expo & ((1 << fmt.w) - 1)) << fmt.t
    return image | value_declets(coef % 10 ** (fmt.p - 1), fmt.t // 10)


def to_decimal(value):
    if value[0] == "I":
        return Decimal("-Infinity" if value[1] else "Infinity")
    if value[0] == "N":
        return Decimal((value[1], tuple(int(c) for c in str(value[2])), "N" if value[3] else "n"))
    return Decimal((value[1], tuple(int(c) for c in str(value[2])), value[3]))


def from_decimal(number):
    sign, digits, exp = number.as_tuple()
    coef = int("".join(map(str, digits))) if digits else 0
    if exp == "F":
        return ("I", sign)
    if exp in ("n", "N"):
        return ("N", sign, coef, exp == "N")
    return ("F", sign, coef, exp)


def flags_of(ctx, tiny_counts=True):
    flags = 0
    if ctx.flags[InvalidOperation]:
        flags |= F_INVALID
    if ctx.flags[DivisionByZero]:
        flags |= F_DIVZERO
    if ctx.flags[Overflow]:
        flags |= F_OVERFLOW
    if ctx.flags[Underflow]:
        flags |= F_UNDERFLOW
    if ctx.flags[Inexact]:
        flags |= F_INEXACT
    tiny = tiny_counts and bool(ctx.flags[Subnormal])
    return flags, tiny


def nan_rule(values):
    """NaN result of the interface manual, or None."""
    flags = F_INVALID if any(v[0] == "N" and v[3] for v in values) else 0
    for want_signaling in (True, False):
        for v in values:
            if v[0] == "N" and v[3] == want_signaling:
                return ("N", v[1], v[2], False), flags
    return None, 0


class Outcome:
    def __init__(self):
        self.result = 0
        self.int_result = 0
        self.flags = 0
        self.trap = 0
        self.cause = 0
        self.writes_reg = 0
        self.new_status_valid = 0
        self.new_status = 0
        self.skip = False

    def fields(self):
        return (self.result, self.int_result, self.flags, self.trap, self.cause, self.writes_reg,
                self.new_status_valid, self.new_status)


def exact_fit(fmt, rounding, number):
    ctx = fmt.context(rounding)
    result = ctx.create_decimal(number)
    flags, tiny = flags_of(ctx)
    return from_decimal(result), flags, tiny


def bracketed(fmt, rounding, compute, digits_extra=10):
    """Round a high-precision value from both ends of its error interval."""
    precision = 3 * fmt.p + digits_extra
    wide = Context(prec=precision, Emax=10**8, Emin=-(10**8), rounding=ROUND_HALF_EVEN, traps=[])
    value = compute(wide)
    if not value.is_finite() or value.is_zero():
        return None
    ulp = Decimal((0, (1,), value.adjusted() - precision + 1))
    exact_ctx = Context(prec=precision + 5, Emax=10**8, Emin=-(10**8), traps=[])
    half = exact_ctx.multiply(ulp, Decimal("1.5"))
    ends = []
    for end in (exact_ctx.subtract(value, half), exact_ctx.add(value, half)):
        ctx = fmt.context(rounding)
        result = ctx.create_decimal(end)
        flags, tiny = flags_of(ctx)
        ends.append((from_decimal(result), flags, tiny))
    if ends[0] != ends[1]:
        return None
    return ends[0]


def remainder_exact(fmt, rounding, a, b):
    e = min(a[3], b[3])
    x = a[2] * 10 ** (a[3] - e)
    y = b[2] * 10 ** (b[3] - e)
    n, r = divmod(x, y)
    if 2 * r > y or (2 * r == y and n % 2 == 1):
        r -= y
    sign = a[1] if r >= 0 else 1 - a[1]
    if r == 0:
        sign = a[1]
    return exact_fit(fmt, rounding, Decimal((sign, tuple(int(c) for c in str(abs(r))), e)))


def to_integer(fmt, rounding, a, signed):
    bad = 1 << 63 if signed else 0
    if a[0] != "F":
        return bad, F_INVALID
    number = to_decimal(a)
    big = Context(prec=20000, Emax=10**8, Emin=-(10**8), rounding=rounding, traps=[])
    integral = big.to_integral_value(number)
    value = int(integral)
    low, high = (-(1 << 63), (1 << 63) - 1) if signed else (0, (1 << 64) - 1)
    if not low <= value <= high:
        return bad, F_INVALID
    return value & ((1 << 64) - 1), F_INEXACT if integral != number else 0


def packed_from(fmt, rounding, low, high):
    low &= (1 << 128) - 1
    high &= (1 << 128) - 1
    nibbles = [(high >> (4 * i)) & 0xF for i in (2, 1, 0)]
    nibbles += [(low >> (4 * i)) & 0xF for i in range(31, 0, -1)]
    sign_nibble = low & 0xF
    if sign_nibble < 0xA or high >> 12 or any(n > 9 for n in nibbles):
        return None
    sign = 1 if sign_nibble in (0xB, 0xD) else 0
    number = Decimal((sign, tuple(nibbles), 0))
    return exact_fit(fmt, rounding, number)


def packed_to(value, high_part):
    if value[0] != "F":
        return (0 if high_part else 0xC), F_INVALID
    digits = str(value[2]).zfill(34)[::-1]
    if high_part:
        return sum(int(digits[31 + i]) << (4 * i) for i in range(3)), 0
    image = 0xD if value[1] else 0xC
    for i in range(31):
        image |= int(digits[i]) << (4 * (i + 1))
    return image, 0


def binary64_float(image):
    return struct.unpack("<d", struct.pack("<Q", image))[0]


def float_image(number):
    return struct.unpack("<Q", struct.pack("<d", number))[0]


def from_binary64(fmt, rmode, image):
    """Expected decimal64 (value, flags, tiny) for a binary64 image."""
    sign = image >> 63
    biased = (image >> 52) & 0x7FF
    fraction = image & B64_FRAC
    if biased == 0x7FF and fraction:
        payload = fraction & (B64_QUIET - 1)
        if payload >= 10 ** (fmt.p - 1):
            payload = 0
        return ("N", sign, payload, False), 0 if fraction & B64_QUIET else F_INVALID, False
    ctx = fmt.context(ROUNDINGS[rmode])
    result = ctx.create_decimal_from_float(binary64_float(image))
    flags, tiny = flags_of(ctx)
    return from_decimal(result), flags, tiny


def decimal_ratio(coef, exp):
    """coef * 10^exp as a numerator and denominator."""
    return (coef * 10**exp, 1) if exp >= 0 else (coef, 10**-exp)


def binary_split(num, den):
    """Significand at the binary64 quantum of num / den, the quantum exponent,
    the comparison of the remainder with half a quantum (or None when exact),
    and the tininess."""
    tiny = num << 1022 < den
    top = num.bit_length() - den.bit_length()
    if num << max(-top, 0) < den << max(top, 0):
        top -= 1
    quantum = max(top - 52, -1074)
    num <<= max(-quantum, 0)
    den <<= max(quantum, 0)
    significand, rest = divmod(num, den)
    half = (2 * rest > den) - (2 * rest < den) if rest else None
    return significand, quantum, half, tiny


def round_binary64(sign, num, den, rmode):
    """A positive num / den to a binary64 image, with flags and tininess."""
    significand, quantum, half, tiny = binary_split(num, den)
    if half is not None:
        up = [half > 0 or (half == 0 and significand & 1), half >= 0, not sign, sign, False][rmode]
        significand += int(bool(up))
    if significand == 1 << 53:
        significand >>= 1
        quantum += 1
    if significand >> 52 and quantum + 52 >= 1024:
        to_inf = rmode in (0, 1) or (rmode == 2 and not sign) or (rmode == 3 and sign)
        return sign << 63 | (B64_INF if to_inf else B64_MAX), F_OVERFLOW | F_INEXACT, tiny
    if significand >> 52:
        image = (quantum + 1075) << 52 | (significand & B64_FRAC)
    else:
        image = significand
    flags = 0
    if half is not None:
        flags = F_INEXACT | (F_UNDERFLOW if tiny else 0)
    return sign << 63 | image, flags, tiny


def to_binary64(a, rmode):
    """Expected binary64 (image, flags, tiny) for a decoded decimal64 source."""
    sign = a[1] << 63
    if a[0] == "I":
        return sign | B64_INF, 0, False
    if a[0] == "N":
        return sign | B64_INF | B64_QUIET | a[2], F_INVALID if a[3] else 0, False
    if a[2] == 0:
        return sign, 0, False
    return round_binary64(a[1], *decimal_ratio(a[2], a[3]), rmode)


TWO_TO_1024 = Fraction(2**1024)
NORMAL_LIMIT = Fraction(1, 2**1022)
HALF = Fraction(1, 2)


def float_fraction(number):
    return TWO_TO_1024 if number == math.inf else Fraction(number)


def binary64_neighbours(x):
    """Adjacent binary64 values low <= x < high of a positive fraction below 2^1024, from float()
    and nextafter, where infinity stands for 2^1024."""
    try:
        near = float(x)
    except OverflowError:
        near = math.inf
    if float_fraction(near) <= x:
        return near, math.nextafter(near, math.inf)
    return math.nextafter(near, 0.0), near


def rounds_away(rmode, sign, low, high, x):
    """Whether x strictly between the binary64 values low and high rounds to high, in magnitude."""
    middle = (float_fraction(low) + float_fraction(high)) / 2
    tie_up = x == middle and float_image(low) & 1 == 1
    return [x > middle or tie_up, x >= middle, not sign, sign, False][rmode]


def binary64_rule(sign, x, rmode):
    """Image, flags and tininess of a positive fraction x converted to binary64, from its
    float() neighbours and the manual's table. Shares no code with round_binary64()."""
    tiny = x < NORMAL_LIMIT
    chosen = math.inf
    if x < TWO_TO_1024:
        low, high = binary64_neighbours(x)
        chosen = low
        if Fraction(low) != x and rounds_away(rmode, sign, low, high, x):
            chosen = high
    if chosen == math.inf:
        to_inf = rmode in (0, 1) or (rmode == 2 and not sign) or (rmode == 3 and sign)
        return sign << 63 | (B64_INF if to_inf else B64_MAX), F_OVERFLOW | F_INEXACT, tiny
    flags = 0
    if Fraction(chosen) != x:
        flags = F_INEXACT | (F_UNDERFLOW if tiny else 0)
    return sign << 63 | float_image(chosen), flags, tiny


def decimal64_rule(sign, x, rmode):
    """Decimal64 value and flags of a positive fraction x, by integer division at the 16-digit
    quantum. An exact value takes the exponent closest to 0 that its coefficient allows."""
    if x >= 1:
        adjusted = len(str(x.numerator // x.denominator)) - 1
    else:
        adjusted = -len(str(x.denominator // x.numerator))
    while x >= Fraction(10) ** (adjusted + 1):
        adjusted += 1
    while x < Fraction(10) ** adjusted:
        adjusted -= 1
    exp = adjusted - 15
    scaled = x / Fraction(10) ** exp
    coef = scaled.numerator // scaled.denominator
    rest = scaled - coef

    if not rest:
        while coef % 10 == 0:
            coef //= 10
            exp += 1
        target = min(max(0, exp - (16 - len(str(coef)))), exp)
        return ("F", sign, coef * 10 ** (exp - target), target), 0

    up = [rest > HALF or (rest == HALF and coef & 1), rest >= HALF, not sign, sign, False][rmode]
    coef += int(bool(up))
    if coef == 10**16:
        coef, exp = 10**15, exp + 1
    return ("F", sign, coef, exp), F_INEXACT


def settle(op, fmt_index, result, flags, tiny, status):
    """Report fields of a binary64 conversion from its result, flags and tininess under the trap
    enables of status."""
    enables = (status >> 8) & 0x1F
    trapping = flags & enables
    if tiny and enables & F_UNDERFLOW:
        trapping |= F_UNDERFLOW
    int_result = result if op == 0x2D else 0
    if trapping:
        return (0, int_result, 0, 1, (trapping & -trapping).bit_length(), 0, 0, 0)
    if op == 0x2C:
        return (encode(FORMATS[fmt_index], result), 0, flags, 0, 0, 1, 0, 0)
    return (0, result, flags, 0, 0, 0, 0, 0)


def fraction_rule(case):
    """Report fields of a binary64 conversion of a finite nonzero source from exact fractions, or
    None for every other case."""
    op, fmt_index, rounding, a, _, _, int_operand, status = case
    rmode = (status >> 16) & 7 if rounding == 7 else rounding
    if fmt_index > 1 or rmode > 4:
        return None
    if op == 0x2C:
        if (int_operand >> 52) & 0x7FF == 0x7FF or not int_operand & ~(1 << 63):
            return None
        sign = int_operand >> 63
        value, flags = decimal64_rule(sign, abs(Fraction(binary64_float(int_operand))), rmode)
        return settle(op, fmt_index, value, flags, False, status)
    value = decode(FORMATS[fmt_index], a)
    if value[0] != "F" or not value[2]:
        return None
    image, flags, tiny = binary64_rule(value[1], Fraction(value[2]) * Fraction(10) ** value[3], rmode)
    return settle(op, fmt_index, image, flags, tiny, status)


def elementary(fmt, rounding, op, a):
    """Expected (value, flags, tiny) of exp, ln, log10 or 10^x, or None to skip."""
    nan, nan_flags = nan_rule([a])
    if nan:
        return nan, nan_flags, False
    exponential = op in (0x18, 0x1B)
    if exponential:
        if a[0] == "I":
            return (("F", 0, 0, 0) if a[1] else ("I", 0)), 0, False
        if a[2] == 0:
            return ("F", 0, 1, 0), 0, False
    else:
        if a[0] == "F" and a[2] == 0:
            return ("I", 1), F_DIVZERO, False
        if a[1]:
            return QNAN_DEFAULT, F_INVALID, False
        if a[0] == "I":
            return ("I", 0), 0, False
    number = to_decimal(a)
    if op == 0x1B and number == number.to_integral_value():
        n = int(number)
        if abs(n) > 10**6:
            huge = Decimal((0, (1,), 10**7 if n > 0 else -(10**7)))
            return exact_fit(fmt, ROUNDINGS[rounding], huge)
        # preferred exponent 0, as for the exact cases of the other functions
        if n < 0:
            power = Decimal((0, (1,), n))
        else:
            zeros = min(n, fmt.p - 1)
            power = Decimal((0, (1,) + (0,) * zeros, n - zeros))
        return exact_fit(fmt, ROUNDINGS[rounding], power)
    if op in (0x19, 0x1A) and a[2] == 10 ** (len(str(a[2])) - 1):
        n = len(str(a[2])) - 1 + a[3]
        if n == 0:
            return ("F", 0, 0, 0), 0, False
        if op == 0x1A:
            return exact_fit(fmt, ROUNDINGS[rounding], Decimal(n))
    functions = {
        0x18: lambda ctx: ctx.exp(number),
        0x19: lambda ctx: ctx.ln(number),
        0x1A: lambda ctx: ctx.log10(number),
        0x1B: lambda ctx: ctx.power(Decimal(10), number),
    }
    if rounding == 0 and op != 0x1B:
        ctx = fmt.context(ROUND_HALF_EVEN)
        result = functions[op](ctx)
        flags, tiny = flags_of(ctx)
        return from_decimal(result), flags, tiny
    if exponential and abs(number) > 10**6:
        huge = Decimal((0, (1,), 10**7 if number > 0 else -(10**7)))
        return exact_fit(fmt, ROUNDINGS[rounding], huge)
    if exponential and number.adjusted() < -(fmt.p + 5):
        return tiny_exponential(fmt, ROUNDINGS[rounding], number, op == 0x1B)
    return bracketed(fmt, ROUNDINGS[rounding], functions[op])


def threshold_argument(rng, fmt, op):
    """An argument of exp or 10^x near the overflow or underflow threshold."""
    hi = Context(prec=fmt.p + 10)
    scale = hi.ln(Decimal(10)) if op == 0x18 else Decimal(1)
    edge = rng.choice([fmt.emax + 1, fmt.emin, fmt.qmin, fmt.qmin - 1])
    centre = hi.multiply(scale, edge)
    offset = Decimal((rng.randrange(2), tuple(int(d) for d in str(rng.randrange(1, 10**6))),
                      -rng.randint(3, fmt.p)))
    return Context(prec=fmt.p).add(centre, offset)


def tiny_exponential(fmt, rounding, x, base10):
    """exp(y) lies between 1 + y and 1 + y + y^2 for a tiny y = x or x ln 10."""
    exact = Context(prec=-2 * x.adjusted() + 4 * fmt.p, Emax=10**8, Emin=-(10**8), traps=[])
    if base10:
        ln10 = Context(prec=3 * fmt.p).ln(Decimal(10))
        slack = Decimal((0, (1,), ln10.adjusted() - 3 * fmt.p + 2))
        factors = sorted([exact.subtract(ln10, slack), exact.add(ln10, slack)])
        if x < 0:
            factors.reverse()
        y_lo, y_hi = exact.multiply(x, factors[0]), exact.multiply(x, factors[1])
    else:
        y_lo = y_hi = x
    lo = exact.add(1, y_lo)
    hi = exact.add(exact.add(1, y_hi), exact.multiply(y_hi, y_hi))
    ends = []
    for end in (lo, hi):
        ctx = fmt.context(rounding)
        result = ctx.create_decimal(end)
        flags, tiny = flags_of(ctx)
        ends.append((from_decimal(result), flags, tiny))
    return ends[0] if ends[0] == ends[1] else None


def expect(op, fmt_index, rounding, img_a, img_b, img_c, int_operand, status):
    out = Outcome()
    rmode = (status >> 16) & 7 if rounding == 7 else rounding
    defined = set(range(0x00, 0x07)) | set(range(0x08, 0x13)) | set(range(0x18, 0x1C)) | \
        set(range(0x20, 0x2B)) | {0x2C, 0x2D, 0x30, 0x31}
    if op not in defined or fmt_index > 3 or rmode > 4 or (op in (0x2C, 0x2D) and fmt_index > 1):
        out.trap, out.cause = 1, 7
        return out
    if op == 0x30:
        out.int_result = status & SR_MASK
        return out
    if op == 0x31:
        if (int_operand >> 16) & 7 > 4:
            out.trap, out.cause = 1, 7
        else:
            out.new_status_valid, out.new_status = 1, int_operand & SR_MASK
        return out

    fmt = FORMATS[fmt_index]
    rounding_name = ROUNDINGS[rmode]
    ctx = fmt.context(rounding_name)
    a, b, c = decode(fmt, img_a), decode(fmt, img_b), decode(fmt, img_c)
    result_fmt = fmt
    value, flags, tiny = None, 0, False
    raw = None
    writes = True
    tiny_counts = True

    def run(function, *operands):
        ctx.clear_flags()
        number = function(*[to_decimal(v) for v in operands])
        return (from_decimal(number),) + flags_of(ctx, tiny_counts)

    if op in (0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x06, 0x0A, 0x0B, 0x0C, 0x0D, 0x0E, 0x0F):
        sources = {0x03: [a, b, c], 0x05: [a], 0x0D: [a], 0x0E: [a], 0x0F: [a]}.get(op, [a, b])
        if op in (0x0A, 0x0B):
            quiet_a = a[0] == "N" and not a[3]
            quiet_b = b[0] == "N" and not b[3]
            if quiet_a and b[0] != "N":
                sources = [b]
            elif quiet_b and a[0] != "N":
                sources = [a]
        value, flags = nan_rule(sources)
        if value is None and op in (0x0A, 0x0B) and len(sources) == 1:
            value = sources[0]

    if value is None:
        if op in (0x0A, 0x0B, 0x0C, 0x0D, 0x0E, 0x0F):
            tiny_counts = False
        if op == 0x00:
            value, flags, tiny = run(ctx.add, a, b)
        elif op == 0x01:
            value, flags, tiny = run(ctx.subtract, a, b)
        elif op == 0x02:
            value, flags, tiny = run(ctx.multiply, a, b)
        elif op == 0x03:
            value, flags, tiny = run(ctx.fma, a, b, c)
        elif op == 0x04:
            value, flags, tiny = run(ctx.divide, a, b)
        elif op == 0x05:
            # an exact root never has more than p digits, so only inexact
            # roots depend on the direction
            value, flags, tiny = run(ctx.sqrt, a)
            if rmode != 0 and flags & F_INEXACT:
                got = bracketed(fmt, rounding_name, lambda cx: cx.sqrt(to_decimal(a)))
                if got is None:
                    out.skip = True
                    return out
                value, flags, tiny = got
        elif op == 0x06:
            if a[0] == "I" or (b[0] == "F" and b[2] == 0):
                value, flags = QNAN_DEFAULT, F_INVALID
            elif b[0] == "I":
                value, flags, tiny = exact_fit(fmt, rounding_name, to_decimal(a))
            else:
                value, flags, tiny = remainder_exact(fmt, rounding_name, a, b)
        elif op in (0x08, 0x09):
            writes = False
            if a[0] == "N" or b[0] == "N":
                signaling = (a[0] == "N" and a[3]) or (b[0] == "N" and b[3])
                flags = F_INVALID if (op == 0x09 or signaling) else 0
                out.int_result = 8
            else:
                order = ctx.compare(to_decimal(a), to_decimal(b))
                out.int_result = {-1: 1, 0: 2, 1: 4}[int(order)]
        elif op == 0x0A:
            value, flags, tiny = run(ctx.min, a, b)
        elif op == 0x0B:
            value, flags, tiny = run(ctx.max, a, b)
        elif op == 0x0C:
            value, flags, tiny = run(ctx.quantize, a, b)
        elif op == 0x0D:
            target = int_operand - (1 << 64) if int_operand >> 63 else int_operand
            if a[0] == "I" or not fmt.qmin <= target <= fmt.qmax:
                value, flags = QNAN_DEFAULT, F_INVALID
            else:
                value, flags, tiny = run(lambda x: ctx.quantize(x, Decimal((0, (1,), target))), a)
        elif op == 0x0E:
            value, flags, tiny = run(ctx.to_integral_value, a)
        elif op == 0x0F:
            value, flags, tiny = run(ctx.to_integral_exact, a)
        elif op in (0x10, 0x11, 0x12):
            sign = {0x10: a[1], 0x11: 1 - a[1], 0x12: 0}[op]
            value = (a[0], sign) + tuple(a[2:])
        elif op in (0x18, 0x19, 0x1A, 0x1B):
            got = elementary(fmt, rmode, op, a)
            if got is None:
                out.skip = True
                return out
            value, flags, tiny = got
        elif 0x20 <= op <= 0x23:
            result_fmt = FORMATS[op - 0x20]
            value, flags = nan_rule([a])
            if value is None:
                if a[0] == "I":
                    value = a
                else:
                    value, flags, tiny = exact_fit(result_fmt, rounding_name, to_decimal(a))
        elif op in (0x24, 0x25):
            number = int_operand - (1 << 64) if (op == 0x24 and int_operand >> 63) else int_operand
            value, flags, tiny = exact_fit(fmt, rounding_name, Decimal(number))
        elif op in (0x26, 0x27):
            writes = False
            out.int_result, flags = to_integer(fmt, rounding_name, a, op == 0x26)
        elif op == 0x28:
            got = packed_from(fmt, rounding_name, img_a, img_b)
            if got is None:
                out.trap, out.cause = 1, 6
                return out
            value, flags, tiny = got
        elif op in (0x29, 0x2A):
            raw, flags = packed_to(a, op == 0x2A)
        elif op == 0x2C:
            value, flags, tiny = from_binary64(fmt, rmode, int_operand)
        elif op == 0x2D:
            writes = False
            out.int_result, flags, tiny = to_binary64(a, rmode)

    if writes:
        out.result = raw if raw is not None else encode(result_fmt, value)
    enables = (status >> 8) & 0x1F
    trapping = flags & enables
    if tiny and enables & F_UNDERFLOW:
        trapping |= F_UNDERFLOW
    if trapping:
        out.result = 0
        out.trap = 1
        out.cause = (trapping & -trapping).bit_length()
        return out
    out.flags = flags
    out.writes_reg = 1 if writes else 0
    return out


class ModelOut(ctypes.Structure):
    _fields_ = [("result", ctypes.c_uint64 * 2), ("int_result", ctypes.c_uint64),
                ("flags", ctypes.c_uint32), ("trap", ctypes.c_uint32), ("cause", ctypes.c_uint32),
                ("writes_reg", ctypes.c_uint32), ("new_status_valid", ctypes.c_uint32),
                ("new_status", ctypes.c_uint64)]


class Model:
    def __init__(self, build):
        os.makedirs(build, exist_ok=True)
        library = os.path.join(build, "libvdfmodel.so")
        sources = [os.path.join(HERE, name) for name in MODEL_SOURCES]
        subprocess.run(["gcc", "-std=c11", "-O2", "-Wall", "-Wextra", "-Werror", "-fPIC", "-shared",
                        "-o", library] + sources, check=True)
        self.lib = ctypes.CDLL(library)
        self.out = (ctypes.c_uint64 * 8)()
        self.lib.vdf_model_elem_string.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int,
                                                   ctypes.c_char_p, ctypes.c_char_p, ctypes.c_size_t]

    def exec(self, op, fmt, rounding, a, b, c, int_operand, status):
        words = []
        for image in (a, b, c):
            words.append((ctypes.c_uint64 * 2)(image & (2**64 - 1), (image >> 64) & (2**64 - 1)))

        out = ModelOut()
        self.lib.vdf_model_exec_u64(ctypes.c_uint32(op), ctypes.c_uint32(fmt), ctypes.c_uint32(rounding),
                                    words[0], words[1], words[2], ctypes.c_uint64(int_operand),
                                    ctypes.c_uint64(status), ctypes.byref(out))
        return (out.result[0] | out.result[1] << 64, out.int_result, out.flags, out.trap, out.cause,
                out.writes_reg, out.new_status_valid, out.new_status)

    def canonical(self, fmt, image):
        words = (ctypes.c_uint64 * 2)(image & (2**64 - 1), (image >> 64) & (2**64 - 1))
        return self.lib.vdf_model_canonical_u64(ctypes.c_uint32(fmt), words)

    def elem_string(self, func, precision, rounding, text):
        buffer = ctypes.create_string_buffer(4096)
        flags = self.lib.vdf_model_elem_string(func, precision, rounding, text.encode(), buffer, 4096)
        return flags, buffer.value.decode()


class Operands:
    """Operand images of every kind, from one seeded generator."""

    def __init__(self, rng):
        self.rng = rng

    def coefficient(self, fmt):
        r = self.rng
        choice = r.random()
        if choice < 0.35:
            return r.randrange(10 ** fmt.p)
        if choice < 0.45:
            return 10 ** fmt.p - 1 - r.randrange(3)
        if choice < 0.55:
            return 10 ** r.randrange(fmt.p)
        digits = r.randrange(1, fmt.p + 1)
        return r.randrange(10 ** digits)

    def exponent(self, fmt):
        r = self.rng
        choice = r.random()
        if choice < 0.4:
            return r.randint(-fmt.p - 4, 4)
        if choice < 0.55:
            return r.randint(fmt.qmin, fmt.qmin + fmt.p + 2)
        if choice < 0.7:
            return r.randint(fmt.qmax - fmt.p - 2, fmt.qmax)
        return r.randint(fmt.qmin, fmt.qmax)

    def finite(self, fmt, exponent=None):
        sign = self.rng.randrange(2)
        exp = self.exponent(fmt) if exponent is None else max(fmt.qmin, min(fmt.qmax, exponent))
        return encode(fmt, ("F", sign, self.coefficient(fmt), exp))

    def special(self, fmt):
        r = self.rng
        sign = r.randrange(2)
        choice = r.random()
        if choice < 0.25:
            value = ("I", sign)
        elif choice < 0.5:
            value = ("F", sign, 0, self.exponent(fmt))
        else:
            digits = r.choice([1, 3, fmt.p - 1])
            value = ("N", sign, r.randrange(10**digits), r.random() < 0.5)
        image = encode(fmt, value)
        if value[0] == "I" and r.random() < 0.5:
            image |= r.getrandbits(fmt.width - 6)
        if value[0] == "N" and r.random() < 0.5:
            image |= r.getrandbits(fmt.w - 1) << fmt.t
        return image

    def noncanonical(self, fmt):
        r = self.rng
        choice = r.random()
        if fmt.bid:
            sign = r.randrange(2) << (fmt.width - 1)
            if choice < 0.4:
                expo = r.randrange(3 << fmt.w)
                if 10**fmt.p < 1 << (fmt.t + 3):
                    coef = r.randrange(10**fmt.p, 1 << (fmt.t + 3))
                    return sign | expo << (fmt.t + 3) | coef
                coef = r.randrange(10**fmt.p, 1 << (fmt.t + 4))
                return sign | 3 << (fmt.width - 3) | expo << (fmt.t + 1) | (coef & ((1 << (fmt.t + 1)) - 1))
            if choice < 0.7:
                expo = r.randrange(3 << fmt.w)
                return sign | 3 << (fmt.width - 3) | expo << (fmt.t + 1) | r.getrandbits(fmt.t + 1)
            payload = r.randrange(10 ** (fmt.p - 1), 1 << fmt.t)
            return sign | 0x1F << (fmt.width - 6) | r.getrandbits(1) << (fmt.width - 7) | payload
        if choice < 0.7:
            image = self.finite(fmt)
        else:
            payload = r.randrange(10 ** (fmt.p - 1))
            image = encode(fmt, ("N", r.randrange(2), payload, r.random() < 0.5))
        for k in range(fmt.t // 10):
            if r.random() < 0.3:
                image &= ~(0x3FF << (10 * k))
                image |= r.choice(NONCANONICAL_DECLETS) << (10 * k)
        return image

    def any(self, fmt):
        r = self.rng
        choice = r.random()
        if choice < 0.6:
            image = self.finite(fmt)
        elif choice < 0.75:
            image = self.special(fmt)
        elif choice < 0.92:
            image = self.noncanonical(fmt)
        else:
            image = r.getrandbits(fmt.width)
        if not fmt.wide and r.random() < 0.1:
            image |= r.getrandbits(64) << 64
        return image

    def near(self, fmt, image):
        """An operand close in exponent to image, to exercise alignment."""
        value = decode(fmt, image)
        if value[0] != "F" or self.rng.random() < 0.3:
            return self.any(fmt)
        exp = value[3] + self.rng.randint(-fmt.p - 3, fmt.p + 3)
        return self.finite(fmt, exp)


ADD_PIPE = [0x00, 0x01, 0x08, 0x09, 0x0A, 0x0B, 0x0C, 0x0D, 0x0E, 0x0F, 0x10, 0x11, 0x12]
LATER_PIPES = [0x02, 0x03, 0x04, 0x05, 0x06, 0x20, 0x21, 0x22, 0x23, 0x24, 0x25, 0x26, 0x27,
               0x28, 0x29, 0x2A]
ELEMENTARY = [0x18, 0x19, 0x1A, 0x1B]


def random_status(rng):
    status = rng.getrandbits(64) & SR_MASK
    status &= ~(7 << 16)
    status |= rng.randrange(5) << 16
    if rng.random() < 0.7:
        status &= ~(0x1F << 8)
    return status


def random_case(rng, operands, op, fmt_index):
    fmt = FORMATS[fmt_index % 4]
    a = operands.any(fmt)
    b = operands.near(fmt, a)
    c = operands.near(fmt, a)
    int_operand = rng.getrandbits(64)
    rounding = rng.choice([0, 1, 2, 3, 4, 0, 7])
    if op == 0x0D:
        int_operand = rng.choice([rng.randint(fmt.qmin - 3, fmt.qmax + 3),
                                  rng.randint(-20, 20), -(1 << 63), (1 << 63) - 1]) & (2**64 - 1)
    elif op in (0x24, 0x25) and rng.random() < 0.5:
        int_operand = rng.randrange(10 ** rng.randint(1, 19)) & (2**64 - 1)
    elif op in (0x26, 0x27) and rng.random() < 0.6:
        value = rng.randrange(-(1 << 64), 1 << 64)
        a = encode(fmt, ("F", int(value < 0), abs(value) % 10**fmt.p, rng.randint(-3, 2)))
    elif op == 0x28:
        digits = [rng.randrange(10) for _ in range(34)]
        high = digits[0] << 8 | digits[1] << 4 | digits[2]
        low = rng.choice([0xA, 0xB, 0xC, 0xD, 0xE, 0xF])
        for i, d in enumerate(reversed(digits[3:])):
            low |= d << (4 * (i + 1))
        if rng.random() < 0.15:
            low ^= rng.choice([0xF0, 0xA << (4 * rng.randint(1, 31)), 0x5])
        if rng.random() < 0.1:
            high |= 1 << rng.randint(12, 127)
        if rng.random() < 0.05:
            high = (high & ~0xF) | 0xC
        a, b = low, high
    elif op == 0x31:
        int_operand = rng.getrandbits(64)
        if rng.random() < 0.8:
            int_operand &= ~(7 << 16)
            int_operand |= rng.randrange(5) << 16
    return (op, fmt_index, rounding, a, b, c, int_operand, random_status(rng))


def targeted_case(rng, operands, op, fmt_index):
    """Operands chosen to land on ties, thresholds and equal values."""
    fmt = FORMATS[fmt_index]
    case = list(random_case(rng, operands, op, fmt_index))
    sign_a, sign_b = rng.randrange(2), rng.randrange(2)
    coef = operands.coefficient(fmt) or 1
    strategy = rng.randrange(5)
    if strategy == 0:
        # a tie or a near tie one digit below a full-precision operand
        exp = rng.randint(fmt.qmin + 2, fmt.qmax)
        a = ("F", sign_a, rng.randrange(10 ** (fmt.p - 1), 10**fmt.p), exp)
        shift = rng.randint(1, 4)
        tail = 5 * 10 ** (shift - 1) + rng.choice([0, 0, 1, -1])
        b = ("F", sign_b, max(tail, 0), exp - shift)
    elif strategy == 1:
        # the same value with another exponent, or zeros of both signs
        if rng.random() < 0.3:
            a = ("F", sign_a, 0, operands.exponent(fmt))
            b = ("F", sign_b, 0, operands.exponent(fmt))
        else:
            coef = coef // 10 ** rng.randrange(4) or 1
            exp = rng.randint(fmt.qmin + 4, fmt.qmax - 4)
            room = fmt.p - len(str(coef))
            k = rng.randint(-min(room, exp - fmt.qmin), min(len(str(coef)) - 1, 0) + 3)
            k = max(-min(room, exp - fmt.qmin), min(k, 0))
            a = ("F", sign_a, coef, exp)
            b = ("F", sign_a if rng.random() < 0.8 else sign_b, coef * 10 ** -k, exp + k)
    elif strategy == 2:
        # results near the underflow threshold
        exp_a = rng.randint(fmt.qmin, fmt.qmin + fmt.p + 2)
        exp_b = rng.randint(fmt.qmin, fmt.qmin + fmt.p + 2)
        if op in (0x02, 0x03):
            exp_b = rng.randint(-fmt.p - 2, fmt.p) - len(str(coef)) + 1
        if op == 0x04:
            exp_b = rng.randint(-fmt.p - 2, fmt.p)
        a = ("F", sign_a, coef, exp_a)
        b = ("F", sign_b, operands.coefficient(fmt) or 1, exp_b)
    elif strategy == 3:
        # results near the overflow threshold
        exp_a = rng.randint(fmt.qmax - fmt.p - 2, fmt.qmax)
        exp_b = rng.randint(fmt.qmax - fmt.p - 2, fmt.qmax)
        if op in (0x02, 0x03, 0x04):
            exp_b = rng.randint(-fmt.p - 2, fmt.p)
        a = ("F", sign_a, coef, exp_a)
        b = ("F", sign_b, operands.coefficient(fmt) or 1, exp_b)
    else:
        # cancellation of nearly equal values
        exp = rng.randint(fmt.qmin + fmt.p, fmt.qmax)
        delta = rng.randrange(1, 1000)
        base = rng.randrange(10 ** (fmt.p - 1), 10**fmt.p - 1000)
        a = ("F", sign_a, base + delta, exp)
        b = ("F", 1 - sign_a if op == 0x00 else sign_a, base, exp + rng.choice([0, 0, -1, 1]))
    b = b[:3] + (max(fmt.qmin, min(fmt.qmax, b[3])),)
    b = b[:2] + (min(b[2], 10**fmt.p - 1),) + b[3:]
    case[3], case[4] = encode(fmt, a), encode(fmt, b)
    if op == 0x03 and rng.random() < 0.5:
        exponents = [a[3], b[3]]
        if fmt.qmin <= a[3] + b[3] <= fmt.qmax:
            exponents.append(a[3] + b[3])
        addend = ("F", rng.randrange(2), operands.coefficient(fmt), rng.choice(exponents))
        case[5] = encode(fmt, addend)
    if rng.random() < 0.5:
        case[7] |= rng.choice([0x08, 0x04, 0x10, 0x1F]) << 8
    return tuple(case)


def directed_cases():
    cases = []
    for fmt_index, fmt in enumerate(FORMATS):
        one = encode(fmt, ("F", 0, 1, 0))
        minus_one = encode(fmt, ("F", 1, 1, 0))
        tiny = encode(fmt, ("F", 0, 1, fmt.qmin))
        largest = encode(fmt, ("F", 0, 10**fmt.p - 1, fmt.qmax))
        snan_long = encode(fmt, ("N", 1, 10 ** (fmt.p - 1) - 1, True))
        for rounding in range(5):
            # exact zero sums and differences
            cases.append((0x00, fmt_index, rounding, one, minus_one, 0, 0, 0))
            cases.append((0x01, fmt_index, rounding, one, one, 0, 0, 0))
            cases.append((0x00, fmt_index, rounding, encode(fmt, ("F", 1, 0, 3)),
                          encode(fmt, ("F", 1, 0, -2)), 0, 0, 0))
            cases.append((0x03, fmt_index, rounding, one, minus_one, one, 0, 0))
            cases.append((0x00, fmt_index, rounding, largest, largest, 0, 0, 0))
            cases.append((0x01, fmt_index, rounding, tiny, encode(fmt, ("F", 0, 2, fmt.qmin)), 0, 0, 0))
            cases.append((0x00, fmt_index, rounding, largest, tiny, 0, 0, 0))
            cases.append((0x01, fmt_index, rounding, largest, tiny, 0, 0, 0))
        for enables in (0, 0x1F00):
            cases.append((0x00, fmt_index, 0, tiny, tiny, 0, 0, enables))
            cases.append((0x00, fmt_index, 0, snan_long, one, 0, 0, enables))
            cases.append((0x0C, fmt_index, 0, largest, tiny, 0, 0, enables))
            cases.append((0x0D, fmt_index, 0, one, 0, 0, fmt.qmax + 1, enables))
            cases.append((0x0D, fmt_index, 0, one, 0, 0, (fmt.qmin - 1) & (2**64 - 1), enables))
            cases.append((0x12, fmt_index, 0, snan_long, 0, 0, 0, enables))
    for op in (0x07, 0x13, 0x17, 0x1C, 0x2B, 0x2F, 0x32, 0x3F):
        cases.append((op, 0, 0, 0, 0, 0, 0, 0))
    for fmt_index in range(4, 8):
        cases.append((0x00, fmt_index, 0, 0, 0, 0, 0, 0))
    for rounding in (5, 6):
        cases.append((0x00, 0, rounding, 0, 0, 0, 0, 0))
    cases.append((0x31, 0, 0, 0, 0, 0, 5 << 16, 0))
    cases.append((0x31, 0, 0, 0, 0, 0, 0xFFFF_FFFF_FFFF_FFFF & ~(7 << 16), 0))
    cases.append((0x30, 0, 0, 0, 0, 0, 0, 0x0000_007F_0F04_1F1F))
    return cases


def canonical_check(model, rng, operands):
    passed = failed = 0
    for _ in range(4000):
        fmt_index = rng.randrange(4)
        fmt = FORMATS[fmt_index]
        image = operands.any(fmt)
        value = decode(fmt, image)
        if value[0] == "N" and value[2] >= 10 ** (fmt.p - 1):
            value = value[:2] + (0,) + value[3:]
        expected = int(image == encode(fmt, value))
        got = model.canonical(fmt_index, image)
        if got == expected:
            passed += 1
        else:
            failed += 1
            if failed <= 10:
                print(f"canonical fmt {fmt_index} image {image:032x}: model {got}, expected {expected}")
    return passed, failed


def declet_check(model):
    """Every declet, as the only nonzero declet of a decimal64 DPD value."""
    passed = failed = 0
    fmt = FORMATS[0]
    for declet in range(1024):
        image = encode(fmt, ("F", 0, 0, 0)) | declet
        expected = encode(fmt, decode(fmt, image))
        got = model.exec(0x10, 0, 0, image, 0, 0, 0, 0)
        if got[0] == expected and got[5] == 1:
            passed += 1
        else:
            failed += 1
            print(f"declet {declet:03x}: model {got[0]:016x}, expected {expected:016x}")
    return passed, failed


def combination_check(model, rng):
    """Every combination field of every format under copy, with random other bits."""
    passed = failed = 0
    for fmt_index, fmt in enumerate(FORMATS):
        for comb in range(32):
            for _ in range(40):
                image = rng.getrandbits(fmt.width) & ~(0x1F << (fmt.width - 6))
                image |= comb << (fmt.width - 6)
                expected = encode(fmt, decode(fmt, image))
                canonical = int(expected == image)
                got = model.exec(0x10, fmt_index, 0, image, 0, 0, 0, 0)
                if got[0] == expected and model.canonical(fmt_index, image) == canonical:
                    passed += 1
                else:
                    failed += 1
                    if failed <= 10:
                        print(f"combination fmt {fmt_index} image {image:032x}: model {got[0]:032x}, "
                              f"expected {expected:032x}")
    return passed, failed


def describe(case):
    op, fmt_index, rounding, a, b, c, int_operand, status = case
    return (f"op {op:02x} fmt {fmt_index} rnd {rounding} a {a:032x} b {b:032x} c {c:032x} "
            f"int {int_operand:016x} status {status:016x}")


def run_cases(model, cases, label, report_limit=20):
    passed = failed = skipped = 0
    for case in cases:
        want = expect(*case)
        if want.skip:
            skipped += 1
            continue
        got = model.exec(*case)
        if got == want.fields():
            passed += 1
        else:
            failed += 1
            if failed <= report_limit:
                names = ("result", "int", "flags", "trap", "cause", "writes", "sr_valid", "sr")
                diffs = ", ".join(f"{n} model {g:x} expected {w:x}"
                                  for n, g, w in zip(names, got, want.fields()) if g != w)
                print(f"{label} mismatch: {describe(case)}: {diffs}")
    print(f"{label}: {passed} passed, {failed} failed, {skipped} skipped")
    return passed, failed


def elem_string_check(model, rng):
    """The arbitrary-precision entry point against the module at roundTiesToEven."""
    passed = failed = 0
    for i in range(300):
        precision = rng.choice([7, 16, 25, 34, 50])
        func = i % 3
        x = Decimal((0, tuple(int(d) for d in str(rng.randrange(1, 10**12))), rng.randint(-14, 2)))
        ctx = Context(prec=precision, Emax=10**12, Emin=1 - 10**12, traps=[])
        want = [ctx.exp, ctx.ln, ctx.log10][func](x)
        flags, text = model.elem_string(func, precision, 0, str(x))
        if flags >= 0 and Decimal(text) == want and Decimal(text).as_tuple() == want.as_tuple():
            passed += 1
        else:
            failed += 1
            if failed <= 10:
                print(f"elem_string func {func} prec {precision} x {x}: model {text}, expected {want}")
    return passed, failed


ELEM_NAMES = {0x18: "exp", 0x19: "ln", 0x1A: "log10", 0x1B: "exp10"}
ELEM_REGIONS = ["near 1", "threshold", "34 digits", "special", "general"]


def exponential_thresholds(fmt, op):
    """Overflow, subnormal, smallest subnormal and zero under roundTiesToEven."""
    wide = Context(prec=3 * fmt.p + 10, Emax=10**8, Emin=-(10**8), traps=[])
    powers = [Decimal(fmt.emax + 1), Decimal(fmt.emin), Decimal(fmt.qmin),
              wide.add(wide.log10(Decimal("0.5")), fmt.qmin)]
    if op == 0x1B:
        return powers
    return [wide.multiply(wide.ln(Decimal(10)), power) for power in powers]


def elem_region(op, fmt, a):
    value = decode(fmt, a)
    if value[0] != "F" or value[2] == 0 or (op in (0x19, 0x1A) and value[1]):
        return "special"
    number = to_decimal(value)
    if op in (0x18, 0x1B):
        if abs(number) < Decimal("0.001"):
            return "near 1"
        if any(abs(number - edge) < 1 for edge in exponential_thresholds(fmt, op)):
            return "threshold"
    elif abs(number - 1) < Decimal("0.001") or number.adjusted() in (fmt.emax, fmt.emin - 1):
        return "near 1" if abs(number - 1) < 1 else "threshold"
    if fmt.wide and len(str(value[2])) == fmt.p:
        return "34 digits"
    return "general"


def elem_class_cases(rng):
    """Near 1, at the thresholds and with 34-digit decimal128 arguments, in every direction."""
    cases = []
    for fmt_index, fmt in enumerate(FORMATS):
        for rounding in range(5):
            status = rng.randrange(5) << 16
            for op in ELEMENTARY:
                if op in (0x19, 0x1A):
                    for k in range(1, fmt.p + 1):
                        for coef in (10**k + 1, 10**k - 1):
                            if coef >= 10**fmt.p:
                                continue
                            cases.append((op, fmt_index, rounding, encode(fmt, ("F", 0, coef, -k)), 0, 0, 0,
                                          status))
                    # the largest and smallest numbers, next to the thresholds of the result
                    for value in (("F", 0, 10**fmt.p - 1, fmt.qmax), ("F", 0, 1, fmt.qmin),
                                  ("F", 0, 10 ** (fmt.p - 1) - 1, fmt.qmin),
                                  ("F", 0, 10 ** (fmt.p - 1) + 1, fmt.qmin)):
                        cases.append((op, fmt_index, rounding, encode(fmt, value), 0, 0, 0, status))
                else:
                    for k in range(1, fmt.p + 6):
                        coef = rng.randrange(1, 10**fmt.p)
                        exp = -k - len(str(coef)) + 1
                        if exp >= fmt.qmin:
                            cases.append((op, fmt_index, rounding,
                                          encode(fmt, ("F", rng.randrange(2), coef, exp)), 0, 0, 0, status))
                    for edge in exponential_thresholds(fmt, op):
                        centre = Context(prec=fmt.p, rounding=ROUND_DOWN).plus(edge)
                        value = from_decimal(centre)
                        coef = value[2] * 10 ** (fmt.p - len(str(value[2])))
                        exp = value[3] - (fmt.p - len(str(value[2])))
                        for step in (-2, -1, 0, 1, 2):
                            cases.append((op, fmt_index, rounding,
                                          encode(fmt, ("F", value[1], coef + step, exp)), 0, 0, 0, status))
                if fmt.wide:
                    for _ in range(12):
                        if op == 0x18:
                            edge = exponential_thresholds(fmt, op)[rng.randrange(4)]
                            shift = Decimal((rng.randrange(2), (1,), -rng.randint(0, 29)))
                            number = Context(prec=fmt.p).add(edge, shift)
                            value = from_decimal(number)
                            if len(str(value[2])) < fmt.p:
                                continue
                        elif op == 0x1B:
                            whole = rng.choice([0, rng.randrange(10), rng.randrange(6144)])
                            places = fmt.p - (len(str(whole)) if whole else 0)
                            coef = whole * 10**places + rng.randrange(10 ** (places - 1), 10**places)
                            value = ("F", rng.randrange(2), coef, -places)
                        else:
                            value = ("F", 0, rng.randrange(10 ** (fmt.p - 1), 10**fmt.p),
                                     rng.randint(fmt.qmin, fmt.qmax))
                        cases.append((op, fmt_index, rounding, encode(fmt, value), 0, 0, 0, status))
    return cases


def elem_coverage_check(model, cases):
    """Every function, format and direction, and every region of every function and format."""
    passed = failed = skipped = 0
    seen = {}
    for case in cases:
        op, fmt_index, rounding, a = case[:4]
        fmt = FORMATS[fmt_index]
        want = expect(*case)
        if want.skip:
            skipped += 1
            continue
        got = model.exec(*case)
        if got != want.fields():
            failed += 1
            if failed <= 20:
                print(f"elementary class mismatch: {describe(case)}: model {got[0]:032x} flags {got[2]:x}, "
                      f"expected {want.result:032x} flags {want.flags:x}")
            continue
        passed += 1
        direction = (case[7] >> 16) & 7 if rounding == 7 else rounding
        region = elem_region(op, fmt, a)
        for key in ((op, fmt.wide, "rounding", direction), (op, fmt.wide, "region", region)):
            seen[key] = seen.get(key, 0) + 1
    for op in ELEMENTARY:
        for wide in (False, True):
            name = f"{ELEM_NAMES[op]} {'decimal128' if wide else 'decimal64'}"
            directions = [seen.get((op, wide, "rounding", r), 0) for r in range(5)]
            regions = [seen.get((op, wide, "region", r), 0) for r in ELEM_REGIONS]
            print(f"elementary coverage {name}: directions {directions}, "
                  + ", ".join(f"{r} {n}" for r, n in zip(ELEM_REGIONS, regions)))
            needed = [r for r in ELEM_REGIONS if r != "34 digits" or wide]
            empty = [f"direction {r}" for r in range(5) if directions[r] == 0]
            empty += [r for r in needed if seen.get((op, wide, "region", r), 0) == 0]
            if empty:
                failed += 1
                print(f"elementary coverage {name}: nothing checked for {', '.join(empty)}")
    print(f"elementary classes: {passed} passed, {failed} failed, {skipped} skipped")
    return passed, failed

B64_DIRECTIONS = [0, 1, 2, 3, 4, 7]
B64_SPECIAL_PAYLOADS = [0, 1, 10**15 - 1, 10**15, (1 << 51) - 1]


def binary_case(rng, op, fmt_index, rounding, operand):
    """A conversion of the binary64 image operand (2C) or of the decimal64 source operand (2D)."""
    if op == 0x2C:
        return (op, fmt_index, rounding, rng.getrandbits(128), 0, 0, operand, random_status(rng))
    return (op, fmt_index, rounding, operand, 0, 0, rng.getrandbits(64), random_status(rng))


def next_image(image, step):
    """The binary64 image step places away from a finite image, in magnitude."""
    return max(0, min(image + step, B64_MAX))


def from_binary_cases(rng):
    """Binary64 images over every exponent, subnormals, exact values and decimal midpoints."""
    images = []
    every_direction = []

    # every biased exponent, with extreme and random fractions
    for biased in range(2048):
        for fraction in (0, 1, B64_FRAC, rng.getrandbits(52), rng.getrandbits(52)):
            images.append(rng.randrange(2) << 63 | biased << 52 | fraction)

    # subnormals of every length
    for bits in range(1, 53):
        for _ in range(6):
            images.append(rng.randrange(2) << 63 | 1 << (bits - 1) | rng.getrandbits(bits - 1))

    # exact results
    for _ in range(1500):
        sign = rng.randrange(2) << 63
        images.append(sign | float_image(float(rng.randrange(1, 1 << rng.randint(1, 53)))))
        dyadic = Fraction(rng.randrange(1, 10 ** rng.randint(1, 8)), 2 ** rng.randint(1, 30))
        images.append(sign | float_image(float(dyadic)))
        images.append(sign | float_image(float(rng.randrange(1, 10**5) * 10 ** rng.randint(0, 30))))
    for n in range(40):
        every_direction.append(float_image(float(10**n)))

    # m / 2^j whose 17 exact digits end in 5 are midpoints at 16 digits
    for j in range(1, 24):
        low = -(-(10**16) // 5**j)
        high = min(10**17 // 5**j, 1 << 53)
        for _ in range(30):
            if low >= high:
                break
            image = float_image(float(Fraction(rng.randrange(low, high) | 1, 2**j)))
            every_direction += [image, next_image(image, 1), next_image(image, -1)]

    # binary64 values next to powers of ten, where rounding carries into a new digit
    for n in range(-323, 309):
        image = float_image(float(Fraction(10) ** n))
        for step in (-2, -1, 0, 1, 2):
            images.append(next_image(image, step))

    # binary64 values next to decimal midpoints over the whole range
    for _ in range(1500):
        coef = rng.randrange(10**15, 10**16) * 10 + 5
        image = float_image(float(Fraction(coef) * Fraction(10) ** rng.randint(-340, 291)))
        every_direction += [image, next_image(image, 1), next_image(image, -1)]

    # infinities and NaNs
    specials = [0, B64_INF]
    for payload in B64_SPECIAL_PAYLOADS + [rng.randrange(10**15), rng.randrange(10**15, 1 << 51)]:
        specials.append(B64_INF | B64_QUIET | payload)
        if payload:
            specials.append(B64_INF | payload)

    cases = []
    for image in images:
        cases.append(binary_case(rng, 0x2C, rng.randrange(2), rng.choice(B64_DIRECTIONS), image))
    for image in every_direction:
        sign = rng.randrange(2) << 63
        for rounding in range(5):
            cases.append(binary_case(rng, 0x2C, rng.randrange(2), rounding, sign | image))
    for image in specials:
        for sign in (0, 1 << 63):
            for fmt_index in (0, 1):
                for enables in (0, F_INVALID << 8, F_INEXACT << 8):
                    cases.append((0x2C, fmt_index, rng.randrange(5), 0, 0, 0, sign | image, enables))
    return cases


def decimal_brackets(value):
    """Decimal64 (coef, exp) next to a positive fraction: both 16-digit roundings and their neighbours."""
    found = []
    for rounding in (ROUND_FLOOR, ROUND_CEILING):
        ctx = Context(prec=16, rounding=rounding, Emax=10**6, Emin=-(10**6))
        number = from_decimal(ctx.divide(Decimal(value.numerator), Decimal(value.denominator)))
        coef, exp = number[2], number[3]
        while coef < 10**15:
            coef, exp = coef * 10, exp - 1
        for step in (-1, 0, 1):
            if 0 < coef + step < 10**16 and FORMATS[0].qmin <= exp <= FORMATS[0].qmax:
                found.append((coef + step, exp))
    return found


def to_binary_cases(rng, operands):
    """Decimal64 sources over every exponent, both subnormal ranges, exact values, midpoints,
    overflow, non-canonical encodings and every special class."""
    d64 = FORMATS[0]
    values = []
    every_direction = []

    # every exponent, with full and short coefficients
    for exp in range(d64.qmin, d64.qmax + 1):
        short = rng.randrange(1, 10 ** rng.randint(1, 16))
        for coef in (rng.randrange(10**15, 10**16), short, 1, 10**16 - 1):
            values.append(("F", rng.randrange(2), coef, exp))

    # binary64 subnormals, the smallest subnormal, the normal threshold and overflow
    for _ in range(3000):
        values.append(("F", rng.randrange(2), rng.randrange(10**15, 10**16), rng.randint(-340, -323)))
    edges = [Fraction(1, 2**1075), Fraction(1, 2**1074), Fraction(3, 2**1075), Fraction(1, 2**1022),
             Fraction(2**53 - 1, 2**1075), Fraction(2**54 - 1, 2**1075),
             Fraction(2**53 - 1) * 2**971, Fraction(2**54 - 1) * 2**970, Fraction(2**1024)]
    every_sign = [("F", 0, coef, exp) for edge in edges for coef, exp in decimal_brackets(edge)]

    # next to every power of two, where rounding carries into a new binary exponent
    for k in range(-1074, 1025):
        for coef, exp in decimal_brackets(Fraction(2) ** k):
            values.append(("F", rng.randrange(2), coef, exp))

    # exact values
    for _ in range(1000):
        whole = rng.randrange(1, 1 << rng.randint(1, 53))
        zeros = rng.randint(0, 16 - len(str(whole)))
        values.append(("F", rng.randrange(2), whole * 10**zeros, -zeros))
        n = rng.randint(1, 22)
        values.append(("F", rng.randrange(2), rng.randrange(1, 10**16 // 5**n) * 5**n, -n))
    for n in range(54):
        every_direction.append(("F", 0, 2**n, 0))

    # exact binary64 midpoints, whose odd part has 54 bits
    for _ in range(600):
        q = rng.randint(0, 22)
        odd = rng.randrange(-(-(2**53) // 5**q), 2**54 // 5**q) | 1
        if (odd * 5**q).bit_length() != 54:
            continue
        shift = rng.randint(0, max(0, len(str(10**16 // odd)) * 3))
        coef = odd << shift
        if coef < 10**16:
            every_direction.append(("F", 0, coef, q))

    # decimal64 values next to midpoints between binary64 values
    for _ in range(1200):
        image = rng.choice([rng.randrange(1, 1 << 52), rng.randrange(1 << 52, B64_MAX)])
        low = Fraction(binary64_float(image))
        high = Fraction(binary64_float(image + 1)) if image + 1 < B64_INF else Fraction(2**1024)
        for coef, exp in decimal_brackets((low + high) / 2):
            every_direction.append(("F", 0, coef, exp))

    cases = []
    for value in values:
        fmt_index = rng.randrange(2)
        image = encode(FORMATS[fmt_index], value)
        cases.append(binary_case(rng, 0x2D, fmt_index, rng.choice(B64_DIRECTIONS), image))
    for value in every_direction:
        value = ("F", rng.randrange(2)) + value[2:]
        for rounding in range(5):
            fmt_index = rng.randrange(2)
            cases.append(binary_case(rng, 0x2D, fmt_index, rounding, encode(FORMATS[fmt_index], value)))
    for value in every_sign:
        for sign in (0, 1):
            for rounding in range(5):
                fmt_index = rng.randrange(2)
                image = encode(FORMATS[fmt_index], ("F", sign) + value[2:])
                cases.append(binary_case(rng, 0x2D, fmt_index, rounding, image))

    # zeros, infinities, NaNs and non-canonical encodings, with random upper bits
    for index in range(3000):
        fmt_index = index & 1
        fmt = FORMATS[fmt_index]
        image = operands.special(fmt) if index % 3 else operands.noncanonical(fmt)
        if index % 5 == 0:
            image |= rng.getrandbits(64) << 64
        cases.append(binary_case(rng, 0x2D, fmt_index, rng.choice(B64_DIRECTIONS), image))
    for fmt_index in (0, 1):
        fmt = FORMATS[fmt_index]
        for payload in (0, 1, 10**15 - 1):
            for signaling in (False, True):
                image = encode(fmt, ("N", rng.randrange(2), payload, signaling))
                for enables in (0, F_INVALID << 8):
                    cases.append((0x2D, fmt_index, 0, image, 0, 0, 0, enables))
        for enables in (F_OVERFLOW << 8, F_UNDERFLOW << 8, F_INEXACT << 8, 0x1F << 8):
            for value in (("F", 0, 1, 309), ("F", 1, 3, -324), ("F", 0, 1, -1), ("F", 0, 5, -1)):
                cases.append((0x2D, fmt_index, 0, encode(fmt, value), 0, 0, 0, enables))
    return cases


def worst_cases():
    """The sources of the rounding-boundary search with both signs, in both encodings and every
    direction, with traps disabled."""
    cases = []
    with open(os.path.join(HERE, "..", "tests", "cases", "bin_worst.txt")) as lines:
        for line in lines:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            for sign in (0, 1):
                for fmt_index in (0, 1):
                    for rounding in range(5):
                        if fields[0] == "b2d":
                            image = sign << 63 | int(fields[1], 16)
                            cases.append((0x2C, fmt_index, rounding, 0, 0, 0, image, 0))
                        else:
                            coef, exp = fields[1].split("E")
                            image = encode(FORMATS[fmt_index], ("F", sign, int(coef), int(exp)))
                            cases.append((0x2D, fmt_index, rounding, image, 0, 0, 0, 0))
    return cases


def binary_illegal_cases(rng):
    cases = []
    for op in (0x2C, 0x2D):
        for fmt_index in range(2, 8):
            cases.append((op, fmt_index, rng.randrange(5), 0, 0, 0, rng.getrandbits(64), 0))
        for rounding in (5, 6):
            cases.append((op, 0, rounding, 0, 0, 0, rng.getrandbits(64), 0))
        for mode in (5, 6, 7):
            cases.append((op, 1, 7, 0, 0, 0, rng.getrandbits(64), mode << 16))
    return cases


def binary_random_cases(rng, operands, count):
    cases = []
    for index in range(count):
        fmt_index = rng.randrange(2)
        rounding = rng.choice(B64_DIRECTIONS)
        if index & 1:
            cases.append(binary_case(rng, 0x2C, fmt_index, rounding, rng.getrandbits(64)))
            continue
        fmt = FORMATS[fmt_index]
        if rng.random() < 0.5:
            coef = rng.randrange(1, 10 ** rng.randint(1, fmt.p))
            image = encode(fmt, ("F", rng.randrange(2), coef, rng.randint(-345, 309) - len(str(coef)) + 1))
        else:
            image = operands.any(fmt)
        cases.append(binary_case(rng, 0x2D, fmt_index, rounding, image))
    return cases


def binary_class(case, want):
    """Coverage class of a binary64 conversion, from its source and expected result."""
    op, fmt_index, rounding, a, _, _, int_operand, status = case
    if want.trap and want.cause == 7:
        return "illegal"
    if op == 0x2C:
        biased = (int_operand >> 52) & 0x7FF
        fraction = int_operand & B64_FRAC
        if biased == 0x7FF:
            if not fraction:
                return "infinity"
            return "quiet NaN" if fraction & B64_QUIET else "signaling NaN"
        if biased == 0 and fraction == 0:
            return "zero"
        digits = Decimal(binary64_float(int_operand)).as_tuple().digits
        if len(digits) == 17 and digits[-1] == 5:
            return "tie"
        if biased == 0:
            return "subnormal"
        return "exact" if len(digits) <= 16 else "inexact"
    fmt = FORMATS[fmt_index]
    value = decode(fmt, a)
    if value[0] == "I":
        return "infinity"
    if value[0] == "N":
        return "signaling NaN" if value[3] else "quiet NaN"
    if value[2] == 0:
        return "zero"
    direction = (status >> 16) & 7 if rounding == 7 else rounding
    num, den = decimal_ratio(value[2], value[3])
    image, flags, tiny = round_binary64(0, num, den, direction)
    if flags & F_OVERFLOW:
        return "overflow"
    if binary_split(num, den)[2] == 0:
        return "tie"
    if tiny:
        return "subnormal" if image else "underflow to zero"
    return "inexact" if flags else "exact"


BINARY_CLASSES = {
    0x2C: ["zero", "subnormal", "exact", "inexact", "tie", "infinity", "quiet NaN", "signaling NaN",
           "illegal"],
    0x2D: ["zero", "underflow to zero", "subnormal", "exact", "inexact", "tie", "overflow", "infinity",
           "quiet NaN", "signaling NaN", "illegal"],
}
BINARY_CAUSES = {0x2C: [1, 5, 7], 0x2D: [1, 3, 4, 5, 7]}


def noncanonical_declet(fmt, image):
    declets = [(image >> (10 * k)) & 0x3FF for k in range(fmt.t // 10)]
    return not fmt.bid and any(declet in NONCANONICAL_DECLETS for declet in declets)


def binary_features(case, want):
    """Sources and outcomes of a binary64 conversion that the class cases must reach besides its class."""
    op, fmt_index, rounding, a, _, _, int_operand, status = case
    if want.trap and want.cause == 7:
        return []
    direction = (status >> 16) & 7 if rounding == 7 else rounding
    features = []
    if op == 0x2C:
        sign = int_operand >> 63
        biased = (int_operand >> 52) & 0x7FF
        fraction = int_operand & B64_FRAC
        if biased == 0x7FF and fraction:
            payload = fraction & (B64_QUIET - 1)
            kind = "quiet" if fraction & B64_QUIET else "signaling"
            if payload:
                features.append(f"{kind} NaN payload {'kept' if payload < 10**15 else 'trimmed'}")
        elif biased == 0x7FF:
            features.append(f"infinity sign {sign}")
        elif not biased and not fraction:
            features.append(f"zero sign {sign}")
        elif not want.trap:
            value = decode(FORMATS[fmt_index], want.result)
            if not want.flags & F_INEXACT:
                place = "above 0" if value[3] > 0 else "0" if value[3] == 0 else "below 0"
                features.append(f"exact exponent {place}")
            elif value[2] == 10**15:
                features.append(f"rounded to a power of ten direction {direction}")
        return features

    fmt = FORMATS[fmt_index]
    value = decode(fmt, a)
    sign = value[1]
    comb = (a >> 58) & 0x1F
    if a >> 64:
        features.append("bits 127:64 set")
    if noncanonical_declet(fmt, a):
        features.append("non-canonical declet in a " + ("NaN" if value[0] == "N" else "finite source"))
    if fmt.bid and comb >> 3 == 3 and comb >> 1 != 15 and (1 << 53 | a & ((1 << 51) - 1)) >= 10**16:
        features.append("BID coefficient above 10^16-1")
    if fmt.bid and value[0] == "N" and a & ((1 << 50) - 1) >= 10**15:
        features.append("BID payload above 10^15-1")
    if value[0] == "I":
        features.append(f"infinity sign {sign}" + (" with trailing bits" if a & ((1 << 58) - 1) else ""))
    elif value[0] == "N":
        kind = "signaling" if value[3] else "quiet"
        features.append(f"{kind} NaN payload {'nonzero' if value[2] else 'zero'}")
    elif not value[2]:
        features.append(f"zero sign {sign}")
    else:
        if len(str(value[2])) + value[3] <= fmt.emin:
            features.append("decimal64 subnormal source")
        image, flags, tiny = round_binary64(sign, *decimal_ratio(value[2], value[3]), direction)
        if flags & F_UNDERFLOW:
            features.append(f"underflow direction {direction}")
        if tiny and image & B64_ALL >> 1 == 1 << 52:
            features.append("tiny rounded to 2^-1022")
        if flags & F_OVERFLOW:
            features.append(f"overflow direction {direction} sign {sign}")
    return features


BINARY_FEATURES = {
    0x2C: ["zero sign 0", "zero sign 1", "infinity sign 0", "infinity sign 1", "quiet NaN payload kept",
           "quiet NaN payload trimmed", "signaling NaN payload kept", "signaling NaN payload trimmed",
           "exact exponent above 0", "exact exponent 0", "exact exponent below 0"]
    + [f"rounded to a power of ten direction {r}" for r in range(5)],
    0x2D: ["zero sign 0", "zero sign 1", "infinity sign 0 with trailing bits",
           "infinity sign 1 with trailing bits", "quiet NaN payload nonzero", "quiet NaN payload zero",
           "signaling NaN payload nonzero", "signaling NaN payload zero",
           "non-canonical declet in a finite source", "non-canonical declet in a NaN",
           "BID coefficient above 10^16-1", "BID payload above 10^15-1", "bits 127:64 set",
           "decimal64 subnormal source", "tiny rounded to 2^-1022"]
    + [f"underflow direction {r}" for r in range(5)]
    + [f"overflow direction {r} sign {sign}" for r in range(5) for sign in (0, 1)],
}


def binary_check(model, cases, label, every_class):
    """Every case against the expected value and, for a finite nonzero source, against the fraction
    rule, then the classes, features, directions, encodings and trap causes that were checked. With
    every_class, any of them left unchecked is a failure."""
    passed = failed = ruled = rule_failed = 0
    seen = {}
    names = ("result", "int", "flags", "trap", "cause", "writes", "sr_valid", "sr")
    for case in cases:
        want = expect(*case)
        got = model.exec(*case)
        rule = fraction_rule(case)
        if rule is not None:
            ruled += 1
            if got != rule:
                rule_failed += 1
                if rule_failed <= 20:
                    diffs = ", ".join(f"{n} model {g:x} rule {w:x}"
                                      for n, g, w in zip(names, got, rule) if g != w)
                    print(f"{label} fraction rule mismatch: {describe(case)}: {diffs}")
        if got != want.fields():
            failed += 1
            if failed <= 20:
                diffs = ", ".join(f"{n} model {g:x} expected {w:x}"
                                  for n, g, w in zip(names, got, want.fields()) if g != w)
                print(f"{label} mismatch: {describe(case)}: {diffs}")
            continue
        passed += 1
        op, fmt_index, rounding, a = case[:4]
        value = decode(FORMATS[fmt_index], a) if op == 0x2D and fmt_index < 2 else ("I", 0)
        direction = (case[7] >> 16) & 7 if rounding == 7 else rounding
        noncanonical = op == 0x2D and fmt_index < 2 and encode(FORMATS[fmt_index], value) != a & B64_ALL
        keys = [("class", binary_class(case, want)), ("direction", direction), ("dynamic", rounding == 7),
                ("encoding", fmt_index), ("cause", want.cause), ("non-canonical", noncanonical)]
        keys += [("feature", feature) for feature in binary_features(case, want)]
        for key in keys:
            seen[(op,) + key] = seen.get((op,) + key, 0) + 1

    failed += rule_failed
    passed += ruled - rule_failed

    for op in (0x2C, 0x2D):
        name = "binary64 to decimal64" if op == 0x2C else "decimal64 to binary64"
        classes = [f"{c} {seen.get((op, 'class', c), 0)}" for c in BINARY_CLASSES[op]]
        directions = [seen.get((op, "direction", r), 0) for r in range(5)]
        encodings = [seen.get((op, "encoding", e), 0) for e in (0, 1)]
        causes = [seen.get((op, "cause", c), 0) for c in BINARY_CAUSES[op]]
        print(f"{label} {name}: directions {directions} (dynamic {seen.get((op, 'dynamic', True), 0)}), "
              f"DPD and BID {encodings}, trap causes {dict(zip(BINARY_CAUSES[op], causes))}, "
              + (f"non-canonical {seen.get((op, 'non-canonical', True), 0)}, " if op == 0x2D else "")
              + ", ".join(classes))
        empty = [c for c in BINARY_CLASSES[op] if not seen.get((op, "class", c))]
        empty += [f"direction {r}" for r in range(5) if not directions[r]]
        empty += [f"encoding {e}" for e in (0, 1) if not encodings[e]]
        empty += [f"cause {c}" for c in BINARY_CAUSES[op] if not seen.get((op, "cause", c))]
        if not seen.get((op, "dynamic", True)):
            empty.append("dynamic rounding")
        if op == 0x2D and not seen.get((op, "non-canonical", True)):
            empty.append("non-canonical sources")
        features = [f"{f} {seen.get((op, 'feature', f), 0)}" for f in BINARY_FEATURES[op]]
        print(f"{label} {name} features: " + ", ".join(features))
        empty += [f for f in BINARY_FEATURES[op] if not seen.get((op, "feature", f))]
        if empty and every_class:
            failed += 1
            print(f"{label} {name}: nothing checked for {', '.join(empty)}")
    print(f"{label}: {passed} passed, {failed} failed, "
          f"fraction rule agreed on {ruled - rule_failed} of {ruled}")
    return passed, failed


def both_encodings(value, upper=0):
    return {index: encode(FORMATS[index], value) | upper for index in (0, 1)}


B64_MAX_SUBNORMAL = (1 << 52) - 1
B64_MIN_NORMAL = 1 << 52
NEGATIVE = 1 << 63
OVERFLOWING = [
    (0, B64_INF, NEGATIVE | B64_INF), (1, B64_INF, NEGATIVE | B64_INF), (2, B64_INF, NEGATIVE | B64_MAX),
    (3, B64_MAX, NEGATIVE | B64_INF), (4, B64_MAX, NEGATIVE | B64_MAX),
]
SMALLEST_SUBNORMAL = [
    (0, 0, NEGATIVE), (1, 0, NEGATIVE), (2, 1, NEGATIVE), (3, 0, NEGATIVE | 1), (4, 0, NEGATIVE),
]
BELOW_NORMAL = [
    (0, B64_MAX_SUBNORMAL, NEGATIVE | B64_MAX_SUBNORMAL),
    (1, B64_MAX_SUBNORMAL, NEGATIVE | B64_MAX_SUBNORMAL),
    (2, B64_MIN_NORMAL, NEGATIVE | B64_MAX_SUBNORMAL),
    (3, B64_MAX_SUBNORMAL, NEGATIVE | B64_MIN_NORMAL),
    (4, B64_MAX_SUBNORMAL, NEGATIVE | B64_MAX_SUBNORMAL),
]
ABOVE_NORMAL = [
    (0, B64_MIN_NORMAL | 1), (1, B64_MIN_NORMAL | 1), (2, B64_MIN_NORMAL | 2), (3, B64_MIN_NORMAL | 1),
    (4, B64_MIN_NORMAL | 1),
]
# 2^-23 is 11920928955078125E-23, a tie at 16 digits
SEVENTEEN_DIGIT_TIE = [(0, 2, 2), (1, 3, 3), (2, 3, 2), (3, 2, 3), (4, 2, 2)]


def manual_rows():
    """(opcode, direction, source, result, flags, trap enables) from the tables and examples of the
    interface manual. A 2C source is a binary64 image and its result a decimal value, a 2D source is a
    decimal value or an image for each encoding and its result a binary64 image."""
    rows = [
        (0x2C, 0, 0x3FE0000000000000, ("F", 0, 5, -1), 0),
        (0x2C, 0, 0x4450000000000000, ("F", 0, 1180591620717411, 6), F_INEXACT),
        (0x2C, 0, 0x4415AF1D78B58C40, ("F", 0, 1000000000000000, 5), 0),
        (0x2C, 0, 0x0000000000000000, ("F", 0, 0, 0), 0),
        (0x2C, 0, 0x8000000000000000, ("F", 1, 0, 0), 0),
        (0x2C, 0, B64_INF, ("I", 0), 0),
        (0x2C, 0, NEGATIVE | B64_INF, ("I", 1), 0),
        (0x2C, 0, B64_INF | B64_QUIET | 123, ("N", 0, 123, False), 0),
        (0x2C, 0, NEGATIVE | B64_INF | B64_QUIET | 10**15, ("N", 1, 0, False), 0),
        (0x2C, 0, B64_INF | 77, ("N", 0, 77, False), F_INVALID),
        (0x2D, 0, ("F", 0, 3, -324), 0x0000000000000001, F_UNDERFLOW | F_INEXACT),
        (0x2D, 0, ("F", 0, 8, -324), 0x0000000000000002, F_UNDERFLOW | F_INEXACT),
        (0x2D, 0, ("F", 0, 1, 309), 0x7FF0000000000000, F_OVERFLOW | F_INEXACT),
        (0x2D, 0, ("F", 1, 0, 200), 0x8000000000000000, 0),
        (0x2D, 0, ("N", 1, 10**15 - 1, True), 0xFFF8000000000000 | (10**15 - 1), F_INVALID),

        # exact results take the exponent closest to 0
        (0x2C, 0, 0x3FF0000000000000, ("F", 0, 1, 0), 0),
        (0x2C, 0, 0x3FC0000000000000, ("F", 0, 125, -3), 0),
        (0x2C, 0, 0x4340000000000000, ("F", 0, 9007199254740992, 0), 0),
        (0x2C, 0, 0x4480F0CF064DD592, ("F", 0, 1000000000000000, 7), 0),
        (0x2C, 0, 0xBE90000000000000, ("F", 1, 2384185791015625, -22), 0),

        # 16 digits of the smallest subnormal and of the largest finite value
        (0x2C, 0, 0x0000000000000001, ("F", 0, 4940656458412465, -339), F_INEXACT),
        (0x2C, 2, 0x0000000000000001, ("F", 0, 4940656458412466, -339), F_INEXACT),
        (0x2C, 3, NEGATIVE | 1, ("F", 1, 4940656458412466, -339), F_INEXACT),
        (0x2C, 0, B64_MAX, ("F", 0, 1797693134862316, 293), F_INEXACT),
        (0x2C, 4, B64_MAX, ("F", 0, 1797693134862315, 293), F_INEXACT),

        # NaN payloads and quieting
        (0x2C, 0, NEGATIVE | B64_INF | B64_QUIET | (10**15 - 1), ("N", 1, 10**15 - 1, False), 0),
        (0x2C, 0, B64_INF | B64_FRAC, ("N", 0, 0, False), 0),
        (0x2C, 0, B64_INF | 1 << 50, ("N", 0, 0, False), F_INVALID),
        (0x2C, 0, NEGATIVE | B64_INF | (10**15 - 1), ("N", 1, 10**15 - 1, False), F_INVALID),
        (0x2C, 0, NEGATIVE | B64_INF | 1, ("N", 1, 1, False), F_INVALID, F_INVALID),
        (0x2C, 0, 0x4450000000000000, ("F", 0, 1180591620717411, 6), F_INEXACT, F_INEXACT),
        (0x2C, 0, 0x3FE0000000000000, ("F", 0, 5, -1), 0, 0x1F),

        # the normal threshold
        (0x2D, 0, ("F", 0, 2225073858507201, -323), B64_MAX_SUBNORMAL, F_UNDERFLOW | F_INEXACT),
        (0x2D, 2, ("F", 0, 2225073858507201, -323), B64_MIN_NORMAL, F_UNDERFLOW | F_INEXACT),
        (0x2D, 0, ("F", 0, 2225073858507202, -323), B64_MIN_NORMAL | 1, F_INEXACT),
        (0x2D, 0, ("F", 0, 3, -324), 0x0000000000000001, F_UNDERFLOW | F_INEXACT, F_UNDERFLOW),

        # zeros, infinities and NaNs of every encoding
        (0x2D, 0, ("F", 1, 0, -398), NEGATIVE, 0),
        (0x2D, 0, ("F", 0, 0, 369), 0, 0),
        (0x2D, 0, {1: NEGATIVE | 3 << 61 | 398 << 51 | ((1 << 51) - 1)}, NEGATIVE, 0),
        (0x2D, 0, {0: encode(FORMATS[0], ("F", 0, 0, 0)) | 0x3FF}, 0x408F380000000000, 0),
        (0x2D, 0, both_encodings(("F", 0, 5, -1), B64_ALL << 64), 0x3FE0000000000000, 0),
        (0x2D, 0, {0: 0x7BFFFFFFFFFFFFFF, 1: 0x7BFFFFFFFFFFFFFF}, B64_INF, 0),
        (0x2D, 0, {0: 0xFBFFFFFFFFFFFFFF, 1: 0xFBFFFFFFFFFFFFFF}, NEGATIVE | B64_INF, 0),
        (0x2D, 0, {0: 0x7DFC000000000005, 1: 0x7DFC000000000005}, B64_INF | B64_QUIET | 5, 0),
        (0x2D, 0, {0: 0x7C000000000003FF}, B64_INF | B64_QUIET | 999, 0),
        (0x2D, 0, {0: 0xFE000000000003FF}, NEGATIVE | B64_INF | B64_QUIET | 999, F_INVALID),
        (0x2D, 0, {1: 0x7C00000000000000 | 10**15}, B64_INF | B64_QUIET, 0),
        (0x2D, 0, {1: 0xFE00000000000000 | ((1 << 50) - 1)}, NEGATIVE | B64_INF | B64_QUIET, F_INVALID),
        (0x2D, 0, ("N", 1, 10**15 - 1, True), 0xFFF8000000000000 | (10**15 - 1), F_INVALID, F_INVALID),
        (0x2D, 0, ("F", 0, 1, 309), B64_INF, F_OVERFLOW | F_INEXACT, F_OVERFLOW),
    ]
    for direction, positive, negative in OVERFLOWING:
        for value in (("F", 0, 1, 309), ("F", 0, 10**16 - 1, 369)):
            rows.append((0x2D, direction, value, positive, F_OVERFLOW | F_INEXACT))
            rows.append((0x2D, direction, ("F", 1) + value[2:], negative, F_OVERFLOW | F_INEXACT))
    for direction, positive, negative in SMALLEST_SUBNORMAL:
        rows.append((0x2D, direction, ("F", 0, 1, -398), positive, F_UNDERFLOW | F_INEXACT))
        rows.append((0x2D, direction, ("F", 1, 1, -398), negative, F_UNDERFLOW | F_INEXACT))
    for direction, positive, negative in BELOW_NORMAL:
        rows.append((0x2D, direction, ("F", 0, 2225073858507201, -323), positive, F_UNDERFLOW | F_INEXACT))
        rows.append((0x2D, direction, ("F", 1, 2225073858507201, -323), negative, F_UNDERFLOW | F_INEXACT))
    for direction, positive in ABOVE_NORMAL:
        rows.append((0x2D, direction, ("F", 0, 2225073858507202, -323), positive, F_INEXACT))
    for direction, positive, negative in SEVENTEEN_DIGIT_TIE:
        for sign, last in ((0, positive), (1, negative)):
            result = ("F", sign, 1192092895507810 + last, -22)
            rows.append((0x2C, direction, sign << 63 | 0x3E80000000000000, result, F_INEXACT))
    return rows


def binary_examples(model):
    """The examples and table rows of the interface manual in both encodings, which the model and the
    checker must both give."""
    passed = failed = 0
    for row in manual_rows():
        op, direction, source, result, flags = row[:5]
        enables = row[5] if len(row) > 5 else 0
        status = enables << 8
        if op == 0x2C:
            images = {0: source, 1: source}
        else:
            images = source if isinstance(source, dict) else both_encodings(source)
        for fmt_index, image in images.items():
            if op == 0x2C:
                case = (op, fmt_index, direction, 0, 0, 0, image, status)
            else:
                case = (op, fmt_index, direction, image, 0, 0, 0, status)
            want = settle(op, fmt_index, result, flags, bool(flags & F_UNDERFLOW), status)
            got = model.exec(*case)
            checker = expect(*case).fields()
            if got == want and checker == want:
                passed += 1
            else:
                failed += 1
                print(f"binary64 manual row {describe(case)}: model {got}, checker {checker}, manual {want}")
    print(f"binary64 manual rows: {passed} passed, {failed} failed")
    return passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="build folder for the shared library")
    parser.add_argument("--seed", type=int, default=20240611)
    parser.add_argument("--cases", type=int, default=48000, help="random add-pipe and later-pipe cases")
    parser.add_argument("--elem", type=int, default=6000, help="random elementary-function cases")
    parser.add_argument("--binary", type=int, default=200000, help="random binary64 conversion cases")
    args = parser.parse_args()

    model = Model(args.build)
    rng = random.Random(args.seed)
    operands = Operands(rng)
    total_pass = total_fail = 0

    def tally(result):
        nonlocal total_pass, total_fail
        total_pass += result[0]
        total_fail += result[1]

    tally(declet_check(model))
    tally(combination_check(model, rng))
    tally(canonical_check(model, rng, operands))
    tally(run_cases(model, directed_cases(), "directed"))

    add_cases = [random_case(rng, operands, rng.choice(ADD_PIPE), rng.randrange(4))
                 for _ in range(args.cases // 4)]
    add_cases += [targeted_case(rng, operands, rng.choice(ADD_PIPE), rng.randrange(4))
                  for _ in range(args.cases // 4)]
    for _ in range(200):
        add_cases.append(random_case(rng, operands, rng.randrange(64), rng.randrange(8)))
    tally(run_cases(model, add_cases, "add pipe"))

    later = [random_case(rng, operands, rng.choice(LATER_PIPES + [0x30, 0x31]), rng.randrange(4))
             for _ in range(args.cases // 4)]
    later += [targeted_case(rng, operands, rng.choice(LATER_PIPES[:5]), rng.randrange(4))
              for _ in range(args.cases // 4)]
    tally(run_cases(model, later, "later pipes"))

    elem_cases = []
    for _ in range(args.elem):
        op = rng.choice(ELEMENTARY)
        fmt_index = rng.randrange(4)
        fmt = FORMATS[fmt_index]
        case = list(random_case(rng, operands, op, fmt_index))
        choice = rng.random()
        if choice < 0.5:
            sign = 0 if op in (0x19, 0x1A) else rng.randrange(2)
            coef = rng.randrange(1, 10**fmt.p)
            digits = len(str(coef))
            case[3] = encode(fmt, ("F", sign, coef, rng.randint(-digits - 3, 3 - digits + 1)))
        elif choice < 0.7 and op in (0x18, 0x1B):
            case[3] = encode(fmt, from_decimal(threshold_argument(rng, fmt, op)))
        elif choice < 0.8 and op in (0x19, 0x1A):
            # arguments next to 1 and to powers of ten
            k = rng.randint(1, fmt.p - 1)
            offset = rng.choice([1, -1]) * rng.randrange(1, 10**rng.randint(1, 3))
            power = rng.randint(-5, 5)
            coef = 10 ** (fmt.p - 1) + offset * 10 ** (fmt.p - 1 - k) if offset > 0 else \
                10**fmt.p + offset * 10 ** (fmt.p - k)
            exp = power - fmt.p + 1 if offset > 0 else power - fmt.p
            coef = max(1, min(coef, 10**fmt.p - 1))
            case[3] = encode(fmt, ("F", 0, coef, exp))
        elem_cases.append(tuple(case))
    tally(run_cases(model, elem_cases, "elementary"))
    tally(elem_coverage_check(model, elem_cases + elem_class_cases(rng)))
    tally(elem_string_check(model, rng))

    started = time.monotonic()
    tally(binary_examples(model))
    binary_cases = from_binary_cases(rng) + to_binary_cases(rng, operands) + binary_illegal_cases(rng)
    tally(binary_check(model, binary_cases, "binary64 classes", True))
    worst = worst_cases()
    for op in (0x2C, 0x2D):
        if not any(case[0] == op for case in worst):
            tally((0, 1))
            print(f"binary64 worst cases: no source for opcode {op:02X}")
    tally(binary_check(model, worst, "binary64 worst cases", False))
    tally(binary_check(model, binary_random_cases(rng, operands, args.binary), "binary64 random", False))
    print(f"binary64 conversions: {len(binary_cases)} class cases, {len(worst)} worst cases and "
          f"{args.binary} random cases in {time.monotonic() - started:.1f} s")

    print(f"model-check: {total_pass} passed, {total_fail} failed")
    return 1 if total_fail or not total_pass else 0


if __name__ == "__main__":
    sys.exit(main())
