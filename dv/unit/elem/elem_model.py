#!/usr/bin/env python3
import argparse
import multiprocessing
import random
import sys
from decimal import Decimal, ROUND_CEILING, ROUND_FLOOR, ROUND_HALF_EVEN, localcontext
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "rtl"))
import gen_vdf_elem_pkg as pkg  # noqa: E402

DIGITS = 34
FORMATS = {16: dict(emin=-383, emax=384, qmin=-398), 34: dict(emin=-6143, emax=6144, qmin=-6176)}
FUNCTIONS = ("exp", "exp10", "ln", "log10")
REF_DIGITS = 100
RN_TARGET = 0.999

# The final step adds 5 at digit p + SNAP + 1 below the leading digit, so the value handed on is
# faithful when the datapath error stays below that bias: half a unit of digit p+4, which is
# 0.005 of a unit of digit p+2.
ERROR_LIMIT = 0.5 / 10 ** (pkg.SNAP_DIGITS - 2)


# BCD vectors hold one digit per byte of a Python integer, least significant digit first.
TO_ASCII = bytes(48 + v if v < 10 else 63 for v in range(256))
FROM_ASCII = bytes((v - 48) if 48 <= v < 58 else 0 for v in range(256))
UNITS = bytes(v % 10 for v in range(256))
TENS = bytes(v // 10 for v in range(256))


class Lanes:
    def __init__(self, digits):
        self.digits = digits
        self.ones = int.from_bytes(b"\x01" * digits, "big")
        self.nines = 9 * self.ones
        self.k118 = 118 * self.ones
        self.mask = (1 << (8 * digits)) - 1
        self.modulus = 10 ** digits
        self.k123 = 123 * self.ones
        self.low7 = 0x7F * self.ones

    def units(self, vector):
        return int.from_bytes(vector.to_bytes(self.digits, "big").translate(UNITS), "big")

    def tens(self, vector):
        return int.from_bytes(vector.to_bytes(self.digits, "big").translate(TENS), "big")

    def pack(self, value):
        text = str(value % self.modulus).rjust(self.digits, "0").encode()
        return int.from_bytes(text.translate(FROM_ASCII), "big")

    def unpack(self, vector, digits=None):
        digits = digits or self.digits
        return int(vector.to_bytes(digits, "big").translate(TO_ASCII))

    def value(self, s, h):
        return (self.unpack(s) + self.unpack(h)) % self.modulus

    # one carry-save step; a subtraction adds the nine's complement and sets the free carry slot
    def add(self, s, h, x, subtract):
        if subtract:
            x = self.nines - x
        t = s + h + x
        carry = ((t + self.k118) >> 7) & self.ones
        s = t - carry * 10
        h = (carry << 8) & self.mask
        if subtract:
            h |= 1
        return s, h

    # one carry-save step on an operand that is already complemented, with the carry slot given
    def add_raw(self, s, h, x, carry_in):
        t = s + h + x
        carry = ((t + self.k118) >> 7) & self.ones
        s = t - carry * 10
        h = (carry << 8) & self.mask
        if carry_in:
            h |= 1
        return s, h

    def shift_left(self, s, h):
        return (s << 8) & self.mask, (h << 8) & self.mask

    # top digits of S plus the carry bits at those positions, no carry from below
    def leading(self, s, h, count):
        top = self.digits - count
        return self.unpack(s >> (8 * top), count) + self.unpack(h >> (8 * top), count)


W = Lanes(pkg.W_DIGITS)
L = Lanes(pkg.E_DIGITS - 1)
E_MOD = 10 ** pkg.E_DIGITS
B_MOD = 10 ** pkg.B_DIGITS
# shift from which a series term lies wholly below the last digit of B
CUBE_LIMIT = pkg.T_DIGITS + pkg.A_FRAC - pkg.T_FRAC


def signed(value, modulus):
    return value - modulus if value >= modulus // 2 else value


def nines(value, digits):
    return 10 ** digits - 1 - value


# alignment of an unsigned source into the W frame: source * 10^-shift, truncated, and the
# nine's complement without the unit when negated
def place(source, shift, negate):
    value = source * 10 ** -shift if shift < 0 else source // 10 ** shift
    value %= W.modulus
    return nines(value, pkg.W_DIGITS) if negate else value


# alignment of a signed table term into the accumulator frame, floor of term * 10^-shift
def align(term, shift):
    value = signed(term, 10 ** pkg.T_DIGITS) * 10 ** (pkg.A_FRAC - pkg.T_FRAC)
    return (value // 10 ** shift) % B_MOD


class Trace:
    def __init__(self):
        self.max_w = 0.0


# exp and 10^x iteration from W[1]; returns (E, scale) with the value E * 10^(scale - FRAC). The
# first factor comes from the integer part of W[1] read from four positions, and step 1 repeats
# j = 2 without scaling W, with a digit of -5 to 5 and the row c/10.
def antilog_iterate(ws, wh, scale, precision, trace):
    index = signed(W.leading(ws, wh, 4) % 10000 // 100, 100)
    assert index in pkg.FIRST, index
    factor, term = pkg.FIRST[index]
    ws, wh = W.shift_left(ws, wh)
    ws, wh = W.add(ws, wh, W.pack(term), True)
    top, low = divmod(factor * 10 ** (pkg.FRAC - pkg.FIRST_E_FRAC), L.modulus)
    es, eh = L.pack(low), 0

    last = pkg.ITER_D128 if precision == 34 else pkg.ITER_D64
    for j in range(1, last + 1):
        field = W.leading(ws, wh, 3) % 1000
        integer = field // 10
        if integer >= 50:
            integer -= 100
        digit = integer + (1 if field % 10 >= 5 else 0)
        assert abs(digit) <= (1 if j == 2 else pkg.DIGIT_MAX), (j, digit)
        if j > 3:
            trace.max_w = max(trace.max_w, abs(signed(W.value(ws, wh), W.modulus)) / 10 ** pkg.FRAC)
        if j == 1:
            ws, wh = W.add(ws, wh, W.pack(repeat_term(digit)), False)
        else:
            ws, wh = W.shift_left(ws, wh)
            ws, wh = W.add(ws, wh, W.pack(step_term(j, digit)), False)
        es, eh, top = e_step(es, eh, top, digit, max(j, 2))

    remainder = signed(W.value(ws, wh), W.modulus)
    e_value = (top * L.modulus + L.unpack(es) + L.unpack(eh) + remainder // 10 ** (last + 1)) % E_MOD
    return e_value, scale


# 10 e at the tens digit as -e modulo 10 and the row fraction c, the row shifted a digit per step
# beyond the series start
def step_term(j, digit):
    if digit == 0:
        return 0
    row = pkg.ROW[(min(j, pkg.SERIES_FIRST), digit)] // 10 ** max(0, j - pkg.SERIES_FIRST)
    return (-digit % 10) * 10 ** (pkg.FRAC + 1) + row


# the repeated step: -e at the units digit, ten's complement modulo 100, and the row c/10
def repeat_term(digit):
    if digit == 0:
        return 0
    return (-digit % 100) * 10 ** pkg.FRAC + pkg.ROW[(1, digit)]


# Carry-save E step: S + H + e (S + H) 10^-j with e split into 0 or 5 and a digit in -2..2. The
# lower 44 digits hold sum digits and carry bits, and the integer digit T is an exact signed
# number. The multiples of S come from S shifted with one guard digit, that of H digit by digit,
# and e T is placed as a two-digit term at 10^(44-j).
def e_step(es, eh, top, digit, j):
    magnitude = abs(digit)
    negative = digit < 0
    big = magnitude >= 3
    small = {1: 1, 2: 2, 3: 2, 4: 1}.get(magnitude, 0)
    guard = (es << 8) >> (8 * j)
    upper = guard >> 8
    terms = []
    if big:
        half = (guard >> 1) & L.low7
        five = (half & L.mask) + 5 * (upper & L.ones)
        terms.append((five, negative))
    if small == 1:
        terms.append((upper, negative ^ big))
    elif small == 2:
        twice = L.units(2 * upper)
        at_least_five = ((guard & L.mask) + L.k123) >> 7 & L.ones
        terms.append((twice + at_least_five, negative ^ big))
    if magnitude:
        terms.append(((eh >> (8 * j)) * magnitude, negative))
    product = magnitude * abs(top)
    if product:
        placed = ((product // 10) << (8 * (L.digits + 1 - j))) + ((product % 10) << (8 * (L.digits - j)))
        terms.append((placed, negative != (top < 0)))
    total = es + eh
    for vector, negate in terms:
        total += L.nines - vector + 1 if negate else vector
        top -= 1 if negate else 0
    high = L.tens(total)
    folded = L.units(total) + ((high << 8) & L.mask)
    carry = L.tens(folded)
    top += (high >> (8 * (L.digits - 1))) + (carry >> (8 * (L.digits - 1)))
    assert -1 <= top <= 2, top
    return L.units(folded), (carry << 8) & L.mask, top


def antilog(kind, sign, norm, adj, precision, trace):
    ws, wh = 0, 0
    if kind == "exp":
        ws, wh = W.add(ws, wh, W.pack(place(norm, -(adj + pkg.FRAC - DIGITS + 2), sign)), False)
        if adj >= 0:
            product = pkg.K_RECIPROCAL * (norm // 10 ** (DIGITS - pkg.K_X_DIGITS))
            if sign:
                product += pkg.K_BIAS * 10 ** (9 - adj)
            k_floor = (product // 10 ** (2 * pkg.K_X_DIGITS - 1 - adj)) % 10 ** 5
            k = k_floor if sign else (k_floor + 1) % 10 ** 5
            scale = -k if sign else k
            products = [(pkg.LN10_HI * k, 32 - pkg.FRAC)]
            if precision == 34:
                products.append((pkg.LN10_LO * k, 66 - pkg.FRAC))
            for product, shift in products:
                ws, wh = W.add(ws, wh, W.pack(place(product, shift, not sign)), False)
        else:
            scale = 0
    else:
        if adj >= 0:
            integer = norm // 10 ** (DIGITS - 1 - adj)
            fraction = norm % 10 ** (DIGITS - 1 - adj)
        else:
            integer, fraction = 0, norm
        if not sign:
            ws, wh = W.add(ws, wh, W.pack(pkg.W_NEG_TEN_LN10), False)
        scale = -integer if sign else integer + 1
        high, low = fraction // 10 ** 17, fraction % 10 ** 17
        products = [(pkg.LN10_HI * high, pkg.FRAC - 40 - adj), (pkg.LN10_HI * low, pkg.FRAC - 23 - adj)]
        if precision == 34:
            products.append((pkg.LN10_LO * high, pkg.FRAC - 6 - adj))
        for product, shift in products:
            ws, wh = W.add(ws, wh, W.pack(place(product, shift, sign)), False)
    e_value, scale = antilog_iterate(ws, wh, scale, precision, trace)
    return e_value, scale - pkg.FRAC


# zero digits between the leading 1 and the next nonzero digit of m above one
def leading_zeros_after_one(norm):
    zeros = DIGITS - 1
    for i in range(DIGITS - 1):
        if (norm // 10 ** i) % 10:
            zeros = DIGITS - 2 - i
    return zeros


# leading nines of m below one, less one as a bound; a coefficient of nines only counts them all
def leading_nines(norm):
    count = DIGITS
    for i in range(DIGITS):
        if (norm // 10 ** i) % 10 != 9:
            count = DIGITS - 1 - i
    return count - 1 if count else 0


def logarithm(kind, norm, adj, precision, trace):
    is_log10 = 1 if kind == "log10" else 0
    index = norm // 10 ** (DIGITS - 2)
    above_one = index // 10 < 5
    k = adj if above_one else adj + 1
    c1_one = pkg.LOG_C1_OPERAND[index] == 10 ** 16
    near = c1_one and k == 0
    zeros = leading_zeros_after_one(norm) if above_one else leading_nines(norm)
    sigma = zeros - 2 if near and zeros > 2 else 0
    start = sigma + 2

    acc = -signed(align(pkg.LOG_FIRST[(is_log10, index)], 0), B_MOD)
    if is_log10:
        acc += k * 10 ** pkg.A_FRAC
    elif k:
        product = abs(k) * pkg.LN10_HI * 10 ** (pkg.A_FRAC - 33)
        if precision == 34:
            product += abs(k) * pkg.LN10_LO // 10 ** (67 - pkg.A_FRAC)
        acc += product if k > 0 else -product
    # a result below zero starts one unit low, so that its nine's complement is its magnitude
    if k < 0 or (k == 0 and not above_one):
        acc -= 1

    ws, wh = 0, 0
    if c1_one:
        addend = place(norm, -(start + (11 if above_one else 10)), False)
    else:
        addend = place(norm * pkg.LOG_C1_OPERAND[index], 3 if above_one else 4, False)
    ws, wh = W.add(ws, wh, W.pack(addend), False)

    last = start + (pkg.ITER_LOG_D128 if precision == 34 else pkg.ITER_LOG_D64) - 1
    digit = 0
    for j in range(start, last + 1):
        raw = W.leading(ws, wh, 5)
        west = signed(raw % 100000, 100000)
        wrap = W.leading(ws, wh, 1) >= 5
        assert wrap == (raw >= 50000)
        if j == start or j <= pkg.SLOW_LAST:
            rounded = 10 * west + 5
            thresholds = pkg.THR_LOG2 if j == 2 else [(2 * h - 17) * 5000 for h in range(18)]
            digit = 9 - sum(1 for t in thresholds if rounded >= t)
        stored = W.unpack(ws) + W.unpack(wh)
        exact = signed(stored % W.modulus, W.modulus)
        assert wrap == (stored - exact >= W.modulus // 2)
        if j > start + 1:
            trace.max_w = max(trace.max_w, abs(exact) / 10 ** pkg.FRAC)

        shift = j - sigma
        if j <= (pkg.J_TABLE if precision == 34 else pkg.J_TABLE_D64):
            acc -= signed(align(pkg.TBL[(is_log10, j, digit)], shift), B_MOD)
        else:
            acc -= signed(align(pkg.LIN[(is_log10, digit)], shift), B_MOD)
            acc += signed(align(pkg.QUAD[(is_log10, digit)], shift + j), B_MOD)
            assert abs(digit) <= 5, (j, digit)
            if shift + 2 * j < CUBE_LIMIT:
                acc -= signed(align(pkg.CUBE[(is_log10, digit)], shift + 2 * j), B_MOD)

        ws, wh = log_step(ws, wh, digit, j, wrap)

        look = 100 * (west + 1000 * digit) + 56
        next_digit = 9 - sum(1 for h in range(18) if look >= (2 * h - 17) * 5000)
        if j + 1 > pkg.SLOW_LAST:
            assert -19 * 5000 < look < 19 * 5000
        digit = next_digit

    acc %= B_MOD
    negative = acc >= B_MOD // 2
    magnitude = B_MOD - 1 - acc if negative else acc
    return negative, magnitude, -(pkg.A_FRAC + sigma)


# units and tens of |e| times a digit value of 0 to 10, as nine's complements for a negative e
def product_tables(digit):
    magnitude = abs(digit)
    units, tens = bytearray(256), bytearray(256)
    for value in range(11):
        product = magnitude * value
        units[value], tens[value] = product % 10, product // 10
        if digit < 0:
            units[value], tens[value] = 9 - units[value], 9 - tens[value]
    return bytes(units), bytes(tens)


PRODUCT_TABLES = {digit: product_tables(digit) for digit in range(-9, 10)}


# W = 10 (W + e) + e W 10^(1-j): the wrap correction, then the units and the tens of the multiple
# of the shifted sum digits plus carry bits, with the digit term 10 e in the top units digit
def log_step(ws, wh, digit, j, wrap):
    magnitude = abs(digit)
    negative = digit < 0
    width = W.digits + 1
    shifted = ((ws + wh) << 8) >> (8 * (j - 1))
    digits = shifted.to_bytes(width, "big")
    unit_table, ten_table = PRODUCT_TABLES[digit]
    units = int.from_bytes(digits.translate(unit_table), "big") >> 8
    tens = int.from_bytes(digits.translate(ten_table), "big") & W.mask
    top = 8 * (W.digits - 1)
    units &= ~(0xFF << top)
    units |= ((9 - magnitude) if negative else magnitude) << top
    position = W.digits + 1 - j
    wrap_term = magnitude << (8 * position) if wrap and 0 <= position < W.digits else 0

    ws, wh = W.shift_left(ws, wh)
    ws, wh = W.add(ws, wh, wrap_term, not negative)
    ws, wh = W.add_raw(ws, wh, units, negative)
    ws, wh = W.add_raw(ws, wh, tens, negative)
    return ws, wh


def shift_down(value, count):
    return value // 10 ** count if count >= 0 else value * 10 ** -count


# Record for vdf_round: (coefficient, exponent, sticky). A directed rounding adds the bias and
# snaps values next to a p-digit number onto it; a rounding to nearest takes p+2 digits as they are.
def final_step(value, base, precision, directed):
    lead = len(str(value)) - 1
    if not directed:
        kept = shift_down(value, lead - precision - 1) % 10 ** (precision + 2)
        return kept, base + lead - precision - 1, True
    bias_at = lead - precision - pkg.SNAP_DIGITS
    biased = value + (5 * 10 ** bias_at if bias_at >= 0 else 0)
    if len(str(biased)) - 1 > lead:
        lead += 1
    low = lead - precision - pkg.SNAP_DIGITS + 1
    window = shift_down(biased, low) % 10 ** pkg.SNAP_DIGITS
    kept = shift_down(biased, lead - precision - 1) % 10 ** (precision + 2)
    if window == 0:
        return kept // 100, base + lead - precision + 1, False
    return kept, base + lead - precision - 1, True


def decode(coef, exponent):
    digits = len(str(coef))
    norm = coef * 10 ** (DIGITS - digits)
    adj = exponent + digits - 1
    return norm, adj


# the record handed to vdf_round, or None for saturated and exact arguments
def model(kind, sign, coef, exponent, precision, trace):
    norm, adj = decode(coef, exponent)
    if kind in ("exp", "exp10"):
        if adj > 4 or (adj == 4 and norm // 10 ** (DIGITS - 1) >= 2):
            return None
        tiny = -(precision + 3) if kind == "exp" else -(precision + 4)
        if adj <= tiny:
            if sign:
                return 0, 10 ** (precision + 2) - 1, -(precision + 2), True, None
            return 0, 10 ** (precision + 1), -(precision + 1), True, None
        # exp near one in decimal128: 1 + x in the accumulator frame, x truncated, then the final step
        if kind == "exp" and precision == 34 and adj <= pkg.NEAR_ADJ:
            magnitude = norm // 10 ** -(adj + pkg.A_FRAC - (DIGITS - 1))
            value = 10 ** pkg.A_FRAC - magnitude if sign else 10 ** pkg.A_FRAC + magnitude
            return 0, None, None, None, (value, -pkg.A_FRAC)
        if kind == "exp10" and adj >= 0 and norm % 10 ** (DIGITS - 1 - adj) == 0:
            return None
        e_value, base = antilog(kind, sign, norm, adj, precision, trace)
        return 0, None, None, None, (e_value, base)
    if norm == 10 ** (DIGITS - 1) and (adj == 0 or kind == "log10"):
        return None
    negative, magnitude, base = logarithm(kind, norm, adj, precision, trace)
    return (1 if negative else 0), None, None, None, (magnitude, base)


def reference(kind, sign, coef, exponent):
    with localcontext() as ctx:
        ctx.prec = REF_DIGITS
        ctx.Emax = 10 ** 6
        ctx.Emin = -10 ** 6
        x = Decimal((sign, tuple(int(c) for c in str(coef)), exponent))
        if kind == "exp":
            return x.exp()
        if kind == "exp10":
            return Decimal(10) ** x
        if kind == "ln":
            return x.ln()
        return x.log10()


def rounded(value, precision, rounding):
    with localcontext() as ctx:
        ctx.prec = precision
        ctx.rounding = rounding
        ctx.Emax = 10 ** 6
        ctx.Emin = -10 ** 6
        return +value


def record_roundings(coefficient, exp_out, sticky, precision):
    handed = Decimal(coefficient).scaleb(exp_out)
    if not sticky:
        value = rounded(handed, precision, ROUND_HALF_EVEN)
        return value, value, value
    above = handed + Decimal(1).scaleb(exp_out - 20)
    return (rounded(above, precision, ROUND_HALF_EVEN), rounded(above, precision, ROUND_FLOOR),
            rounded(above, precision, ROUND_CEILING))


# error of the value before the final step, and the roundings of the records
def check_one(kind, sign, coef, exponent, precision, bias_always=False):
    trace = Trace()
    result = model(kind, sign, coef, exponent, precision, trace)
    if result is None:
        return None
    result_sign, coefficient, exp_out, sticky, prefinal = result
    exact = reference(kind, sign, coef, exponent)
    with localcontext() as ctx:
        ctx.prec = REF_DIGITS
        ctx.Emax = 10 ** 6
        ctx.Emin = -10 ** 6
        magnitude = abs(exact)
        sign_ok = (exact < 0) == bool(result_sign)
        if prefinal:
            value, base = prefinal
            nearest, _, _ = record_roundings(*final_step(value, base, precision, bias_always),
                                             precision)
            _, down, up = record_roundings(*final_step(value, base, precision, True), precision)
        else:
            nearest, down, up = record_roundings(coefficient, exp_out, sticky, precision)
        lower = rounded(magnitude, precision, ROUND_FLOOR)
        upper = rounded(magnitude, precision, ROUND_CEILING)
        faithful = sign_ok and all(r in (lower, upper) for r in (nearest, down, up))
        correct = sign_ok and nearest == rounded(magnitude, precision, ROUND_HALF_EVEN)
        unit = Decimal(1).scaleb(magnitude.adjusted() - precision - 1)
        error = 0.0
        if prefinal:
            error = float(abs(Decimal(prefinal[0]).scaleb(prefinal[1]) - magnitude) / unit)
        snapped = prefinal is not None and not final_step(*prefinal, precision, True)[2]
    return error, faithful, correct, trace.max_w, snapped


def log_uniform(rng, low, high):
    return Decimal(10) ** Decimal(rng.uniform(low, high))


def to_parts(value, precision):
    with localcontext() as ctx:
        ctx.prec = precision
        d = +Decimal(value)
        t = d.as_tuple()
        return t.sign, int("".join(map(str, t.digits))), t.exponent


def randomize_tail(rng, sign, coef, exponent, precision):
    digits = len(str(coef))
    if digits < precision:
        coef *= 10 ** (precision - digits)
        exponent -= precision - digits
    half = precision // 2
    coef = coef // 10 ** half * 10 ** half + rng.randrange(10 ** half)
    return sign, coef, exponent


# argument classes: broad, near 0 or 1, large, near the overflow and underflow edges, and
# short coefficients
def draw(kind, precision, rng):
    fmt = FORMATS[precision]
    choice = rng.random()
    with localcontext() as ctx:
        ctx.prec = precision + 20
        ctx.Emax = 10 ** 6
        ctx.Emin = -10 ** 6
        if kind in ("exp", "exp10"):
            span = Decimal(10).ln() if kind == "exp" else Decimal(1)
            top = (fmt["emax"] + 1) * span
            bottom = (fmt["qmin"] - 1) * span
            if choice < 0.35:
                value = Decimal(rng.choice((-1, 1))) * log_uniform(rng, -1, 3.9)
                return randomize_tail(rng, *to_parts(value, precision), precision)
            if choice < 0.6:
                value = Decimal(rng.choice((-1, 1))) * log_uniform(rng, -precision - 5, -1)
                return randomize_tail(rng, *to_parts(value, precision), precision)
            if choice < 0.7:
                return to_parts(top - log_uniform(rng, -precision, 1), precision)
            if choice < 0.8:
                return to_parts(bottom + Decimal(rng.choice((-1, 1))) *
                                log_uniform(rng, -precision, 1), precision)
            if choice < 0.9:
                value = Decimal(rng.randrange(-300, 300)) + \
                    Decimal(rng.choice((-1, 1))) * log_uniform(rng, -precision + 1, -1)
                return to_parts(value, precision)
            coef = rng.randrange(1, 10 ** rng.randrange(1, 8))
            return rng.randrange(2), coef, rng.randrange(-8, 2)
        if choice < 0.3:
            exponent = rng.randrange(fmt["qmin"], fmt["emax"] - precision + 2)
            return 0, rng.randrange(10 ** (precision - 1), 10 ** precision), exponent
        if choice < 0.65:
            value = 1 + Decimal(rng.choice((-1, 1))) * log_uniform(rng, -precision, -0.5)
            return to_parts(value, precision)
        if choice < 0.8:
            base = rng.choice((Decimal("0.5"), Decimal(5), Decimal("0.95"), Decimal("1.1"),
                               Decimal(10), Decimal("0.1")))
            value = base * (1 + Decimal(rng.choice((-1, 1))) * log_uniform(rng, -precision, -2))
            sign, coef, exponent = to_parts(value, precision)
            return sign, coef, exponent + rng.randrange(-20, 20)
        if choice < 0.9:
            exponent = rng.choice((fmt["qmin"], fmt["qmin"] + 1, fmt["emax"] - precision + 1))
            return 0, rng.randrange(1, 10 ** precision), exponent
        return 0, rng.randrange(1, 10 ** rng.randrange(1, precision + 1)), \
            rng.randrange(fmt["qmin"], fmt["emax"] - precision + 2)


# arguments that stress one rule each: all-nines and one-ulp neighbours of 1, the near-one and
# tiny exp limits, midpoint neighbours, integers plus a little, and the range edges
EDGE_CASES = [
    ("ln", 34, 0, 10 ** 34 - 1, -34), ("log10", 34, 0, 10 ** 34 - 1, -34),
    ("ln", 16, 0, 10 ** 16 - 1, -16), ("log10", 16, 0, 10 ** 16 - 1, -16),
    ("ln", 34, 0, 10 ** 33 + 1, -33), ("log10", 34, 0, 10 ** 33 + 1, -33),
    ("ln", 16, 0, 10 ** 15 + 1, -15), ("log10", 16, 0, 10 ** 15 + 1, -15),
    ("ln", 34, 0, 10 ** 33 - 1, -33), ("ln", 34, 0, 5 * 10 ** 33 - 1, -33),
    ("exp", 34, 0, 10 ** 21 - 1, -41), ("exp", 34, 1, 10 ** 21 - 1, -41),
    ("exp", 34, 0, 10 ** 21 + 1, -41), ("exp", 16, 1, 3, -8), ("exp", 16, 0, 3, -8),
    ("exp", 16, 0, 1, -18), ("exp", 16, 1, 1, -18), ("exp", 34, 0, 1, -36),
    ("exp10", 16, 0, 10 ** 15 + 1, -15), ("exp10", 16, 1, 10 ** 15 + 1, -15),
    ("exp10", 34, 0, 2 * 10 ** 33 + 1, -33), ("exp10", 34, 1, 10 ** 34 - 1, -34),
    ("exp", 16, 0, 8864952608027076, -13), ("exp", 34, 1, 1422306811942422019191248822616867, -29),
    ("exp10", 16, 0, 3849999999999999, -13), ("exp10", 34, 1, 6176999999999999999999999999999999, -30),
]


def empty_stats():
    return dict(count=0, error=0.0, worst=None, unfaithful=0, correct=0, max_w=0.0, snapped=0,
                bad=[])


def run_chunk(job):
    kind, precision, seed, count, bias_always = job
    rng = random.Random(seed)
    stats = empty_stats()
    while stats["count"] < count:
        sign, coef, exponent = draw(kind, precision, rng)
        if coef == 0 or (kind in ("ln", "log10") and sign):
            continue
        result = check_one(kind, sign, coef, exponent, precision, bias_always)
        if result is None:
            continue
        error, faithful, correct, max_w, snapped = result
        stats["count"] += 1
        if error > stats["error"]:
            stats["error"] = error
            stats["worst"] = (sign, coef, exponent)
        if not faithful:
            stats["unfaithful"] += 1
            stats["bad"].append((sign, coef, exponent))
        stats["correct"] += 1 if correct else 0
        stats["max_w"] = max(stats["max_w"], max_w)
        stats["snapped"] += 1 if snapped else 0
    return kind, precision, stats


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", type=int, default=2000,
                        help="arguments per function in decimal64, a quarter as many in decimal128")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=multiprocessing.cpu_count())
    parser.add_argument("--only", choices=FUNCTIONS)
    parser.add_argument("--bias-always", action="store_true",
                        help="bias and snap under rounding to nearest too")
    args = parser.parse_args()

    chunk = 500
    jobs = []
    for precision, share in ((16, 1), (34, 4)):
        count = max(1, args.check // share)
        for kind in FUNCTIONS:
            if args.only and kind != args.only:
                continue
            for start in range(0, count, chunk):
                seed = (args.seed * 1000003 + precision * 7919 + FUNCTIONS.index(kind) * 104729 +
                        start) & 0xFFFFFFFF
                jobs.append((kind, precision, seed, min(chunk, count - start), args.bias_always))

    totals = {}
    edge_failures = []
    for kind, precision, sign, coef, exponent in EDGE_CASES:
        result = check_one(kind, sign, coef, exponent, precision, args.bias_always)
        if result and (result[0] > ERROR_LIMIT or not result[1] or not result[2]):
            edge_failures.append((kind, precision, sign, coef, exponent))
    with multiprocessing.Pool(args.jobs) as pool:
        for kind, precision, stats in pool.imap_unordered(run_chunk, jobs):
            total = totals.setdefault((precision, kind), empty_stats())
            total["count"] += stats["count"]
            if stats["error"] >= total["error"]:
                total["error"], total["worst"] = stats["error"], stats["worst"]
            for key in ("unfaithful", "correct", "snapped"):
                total[key] += stats[key]
            total["max_w"] = max(total["max_w"], stats["max_w"])
            total["bad"] += stats["bad"]

    failed = False
    print(f"{'format':10} {'function':8} {'args':>8} {'max error':>11} {'RN correct':>11} "
          f"{'unfaithful':>10} {'snapped':>8} {'max |W|':>8}")
    for (precision, kind), total in sorted(totals.items(), key=lambda item: (item[0][0],
                                                                           FUNCTIONS.index(item[0][1]))):
        rate = total["correct"] / total["count"]
        name = "decimal64" if precision == 16 else "decimal128"
        print(f"{name:10} {kind:8} {total['count']:8d} {total['error']:11.3e} "
              f"{100 * rate:10.4f}% {total['unfaithful']:10d} {total['snapped']:8d} "
              f"{total['max_w']:8.3f}")
        if total["error"] > ERROR_LIMIT or total["unfaithful"] or rate < RN_TARGET:
            failed = True
            print(f"  fails: worst {total['worst']}, unfaithful {total['bad'][:3]}")
    print(f"edge cases: {len(EDGE_CASES)}, failing {len(edge_failures)}")
    for case in edge_failures:
        failed = True
        print(f"  fails: {case}")
    print(f"max error in units of digit p+2 of the exact result, limit {ERROR_LIMIT}; "
          f"roundTiesToEven target {RN_TARGET:.1%}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
