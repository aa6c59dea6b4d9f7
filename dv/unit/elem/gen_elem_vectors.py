#!/usr/bin/env python3
import argparse
import random
from decimal import Context, Decimal, ROUND_CEILING, ROUND_FLOOR, ROUND_HALF_EVEN

OPS = ("exp", "ln", "log10", "exp10")
FORMATS = {0: dict(p=16, qmin=-398, qmax=369), 1: dict(p=34, qmin=-6176, qmax=6111)}
CLS_ZERO, CLS_FINITE, CLS_INF, CLS_QNAN, CLS_SNAN = range(5)
FLAG_INVALID, FLAG_DIVZERO = 1, 2
WORK = Context(prec=90, Emax=10**8, Emin=-10**8)
FLUSH_CASES = {("exp", 0), ("exp", 1), ("ln", 0), ("ln", 1)}
# ln of 1.02e5 runs from c1 = 1 and borrows only k ln10, so grants held past its last digit step
# leave it in the drain state, and the flush lands inside that wait
DRAIN_CASE = (0, CLS_FINITE, 3, 102)
DRAIN_HOLD = {0: 40, 1: 60}
DRAIN_FLUSH = {0: 36, 1: 56}
# exp arguments whose E step sums 47 at the last digit, the largest column sum it can form. A digit
# of -3 or -4 with E at one or more negates the multiple of 5, e times the carry bits and e T, and
# their three units land on that digit. Entries are (d128, sign, exponent, coefficient).
COLUMN_CASES = [
    (0, 0, -6, 45848), (0, 0, -7, 26606), (0, 0, -7, 2343757), (0, 0, -8, 1544189),
    (0, 0, -8, 5633510), (0, 0, -17, 4590203986940753), (0, 1, -4, 874261),
    (1, 0, -3, 844), (1, 0, -5, 58279), (1, 0, -7, 1781), (1, 0, -8, 48498),
    (1, 1, -29, 1422306646480112097018173950630098), (1, 1, -32, 8737826984930083095899201063690106),
    (1, 1, -33, 4584884774695143772590783996441055),
]
# exp arguments whose k estimate folds a column of 50 or 51. The leading digits put a sum of 44 or
# 45 on the column that the bias of a negative x raises by 6, at an adjusted exponent of 3 or 4.
# Entries are (d128, sign, exponent, coefficient).
ESTIMATE_CASES = [(1, 1, -2, 132597), (1, 1, -2, 139599), (1, 1, -1, 113259), (1, 1, -1, 113289)]


def bcd(value):
    return "%034d" % value


def exact_value(op, x):
    if op == "exp":
        return WORK.exp(x)
    if op == "ln":
        return WORK.ln(x)
    if op == "log10":
        return WORK.log10(x)
    return WORK.power(Decimal(10), x)


def neighbours(value, p):
    # the two p-digit numbers around value, in an unbounded exponent range
    adjusted = value.adjusted()
    quantum = Decimal(1).scaleb(adjusted - p + 1)
    low = value.quantize(quantum, rounding=ROUND_FLOOR, context=WORK)
    high = value.quantize(quantum, rounding=ROUND_CEILING, context=WORK)
    result = []
    for number in (low, high):
        _, digits, exponent = number.as_tuple()
        coef = int("".join(map(str, digits)))
        while coef >= 10**p:
            coef //= 10
            exponent += 1
        while coef and coef < 10**(p - 1):
            coef *= 10
            exponent -= 1
        result.append((coef, exponent))
    return result


def emax_adjusted(fmt):
    return fmt["qmax"] + fmt["p"] - 1


def line_for(op, d128, rmode, sign, cls, exponent, coef, flush_at=-1):
    fmt = FORMATS[d128]
    p = fmt["p"]
    head = "%s %d %d %d %d %d %s" % (op, d128, rmode, sign, cls, exponent, bcd(coef))
    if cls in (CLS_QNAN, CLS_SNAN):
        flags = FLAG_INVALID if cls == CLS_SNAN else 0
        return "%s nan %s %d 0 0 %d %d" % (head, bcd(coef), sign, flags, flush_at)
    exp_family = op in ("exp", "exp10")
    if cls == CLS_INF:
        if exp_family:
            kind = "zero 0" if sign else "inf 0"
            return "%s %s 0 0 0 0 %d" % (head, kind, flush_at)
        if sign:
            return "%s nan %s 0 0 0 %d %d" % (head, bcd(0), FLAG_INVALID, flush_at)
        return "%s inf 0 0 0 0 0 %d" % (head, flush_at)
    x = Decimal((sign, tuple(int(c) for c in str(coef)), exponent)) if coef else Decimal(0)
    if coef == 0 or cls == CLS_ZERO:
        if exp_family:
            return "%s exact %s %d %s %d 0 %d" % (head, bcd(10**(p - 1)), 1 - p, bcd(10**(p - 1)),
                                                  1 - p, flush_at)
        return "%s inf 1 0 0 0 %d %d" % (head, FLAG_DIVZERO, flush_at)
    if not exp_family and sign:
        return "%s nan %s 0 0 0 %d %d" % (head, bcd(0), FLAG_INVALID, flush_at)
    if exp_family and x.copy_abs() > 30000:
        kind = "unf" if sign else "ovf"
        return "%s %s 0 0 0 0 0 %d" % (head, kind, flush_at)
    value = exact_value(op, x)
    if value == 0:
        return "%s zero 0 0 0 0 0 %d" % (head, flush_at)
    if value.adjusted() > emax_adjusted(fmt) + 5:
        return "%s ovf 0 0 0 0 0 %d" % (head, flush_at)
    if value.adjusted() < fmt["qmin"] - 5:
        return "%s unf 0 0 0 0 0 %d" % (head, flush_at)
    (low_coef, low_exp), (high_coef, high_exp) = neighbours(value, p)
    kind = "exact" if (low_coef, low_exp) == (high_coef, high_exp) else "val"
    value_sign = 1 if value < 0 else 0
    if value_sign:
        # neighbours by magnitude, the smaller first
        low_coef, low_exp, high_coef, high_exp = high_coef, high_exp, low_coef, low_exp
    # which neighbour is the correctly rounded result under roundTiesToEven
    nearest = Context(prec=p, rounding=ROUND_HALF_EVEN, Emax=10**8, Emin=-10**8).plus(value)
    lower_value = WORK.scaleb(Decimal(low_coef), low_exp)
    upper = 0 if WORK.compare(WORK.copy_abs(nearest), lower_value) == 0 else 1
    return "%s %s %s %d %s %d %d %d %d" % (head, kind, bcd(low_coef), low_exp, bcd(high_coef),
                                           high_exp, value_sign, flush_at, upper)


def random_coef(rng, p):
    digits = rng.randint(1, p)
    return rng.randint(10**(digits - 1), 10**digits - 1)


def finite_case(rng, op, d128):
    fmt = FORMATS[d128]
    p = fmt["p"]
    pick = rng.random()
    coef = random_coef(rng, p)
    length = len(str(coef))
    if op in ("exp", "exp10"):
        sign = rng.randint(0, 1)
        if pick < 0.1:
            adjusted = rng.randint(-(p + 8), -(p + 2))
        elif pick < 0.2 and op == "exp10":
            # integral arguments
            value = rng.randint(-450 if not d128 else -6200, 450 if not d128 else 6200) or 1
            zeros = rng.randint(0, 3)
            return (1 if value < 0 else 0), CLS_FINITE, -zeros, abs(value) * 10**zeros
        elif pick < 0.25:
            adjusted = rng.randint(5, 8)
        else:
            adjusted = rng.randint(-(p + 2), 3 if not d128 else 4)
        exponent = adjusted - length + 1
        return sign, CLS_FINITE, exponent, coef
    sign = 0
    if pick < 0.15:
        # near one
        gap = rng.randint(1, p + 2)
        delta = random_coef(rng, 6)
        value = Decimal(1) + (Decimal(delta).scaleb(-gap - 5) * (1 if rng.random() < 0.5 else -1))
        value = Context(prec=p).plus(value)
        _, digits, exponent = value.as_tuple()
        return 0, CLS_FINITE, exponent, int("".join(map(str, digits)))
    if pick < 0.25:
        # powers of ten
        adjusted = rng.randint(-300 if not d128 else -6000, 300 if not d128 else 6000)
        zeros = rng.randint(0, p - 1)
        return 0, CLS_FINITE, adjusted - zeros, 10**zeros
    exponent = rng.randint(fmt["qmin"], fmt["qmax"])
    return sign, CLS_FINITE, exponent, coef


def special_cases(op, d128):
    p = FORMATS[d128]["p"]
    payload = 10**(p - 2) + 12345
    cases = [
        (0, CLS_ZERO, 0, 0), (1, CLS_ZERO, 5, 0), (0, CLS_INF, 0, 0), (1, CLS_INF, 0, 0),
        (0, CLS_QNAN, 0, payload), (1, CLS_SNAN, 0, 77), (0, CLS_SNAN, 0, 0),
        (1, CLS_FINITE, -3, 12345), (0, CLS_FINITE, 0, 1), (0, CLS_FINITE, -5, 100000),
        (0, CLS_FINITE, 2, 1), (0, CLS_FINITE, -7, 1), (0, CLS_FINITE, 0, 2),
        (1, CLS_FINITE, 0, 2), (0, CLS_FINITE, -1, 5), (1, CLS_FINITE, -1, 5),
        (0, CLS_FINITE, 0, 10**(p - 1)), (0, CLS_FINITE, -(p + 3), 1),
        (1, CLS_FINITE, -(p + 3), 1), (0, CLS_FINITE, -(2 * p + 2), 10**(p - 1) + 1),
        (0, CLS_FINITE, 1, 19999), (1, CLS_FINITE, 1, 19999), (0, CLS_FINITE, 0, 20000),
        (1, CLS_FINITE, 0, 20000), (0, CLS_FINITE, 0, 886), (1, CLS_FINITE, 0, 918),
    ]
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=250)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lines = []
    holds = []
    for op in OPS:
        for d128 in (0, 1):
            p = FORMATS[d128]["p"]
            for case in special_cases(op, d128):
                lines.append(line_for(op, d128, rng.randint(0, 4), *case))
            for _ in range(args.count):
                case = finite_case(rng, op, d128)
                if case[3] >= 10**p:
                    continue
                lines.append(line_for(op, d128, rng.randint(0, 4), *case))
            if (op, d128) in FLUSH_CASES:
                sweep = 110 if d128 else 60
                case = (0, CLS_FINITE, -1, 123) if op == "exp" else (0, CLS_FINITE, -2, 31416)
                for cycle in range(sweep):
                    lines.append(line_for(op, d128, 0, *case, flush_at=cycle))
            holds += [0] * (len(lines) - len(holds))
    for number, (d128, sign, exponent, coef) in enumerate(COLUMN_CASES + ESTIMATE_CASES):
        lines.append(line_for("exp", d128, number % 5, sign, CLS_FINITE, exponent, coef))
    holds += [0] * (len(lines) - len(holds))
    for d128 in (0, 1):
        lines.append(line_for("ln", d128, 0, *DRAIN_CASE))
        lines.append(line_for("ln", d128, 0, *DRAIN_CASE, flush_at=DRAIN_FLUSH[d128]))
        holds += [DRAIN_HOLD[d128]] * 2
    with open(args.out, "w") as out:
        for line, hold in zip(lines, holds):
            if len(line.split()) == 14:
                line += " 0"
            out.write("%s %d\n" % (line, hold))


if __name__ == "__main__":
    main()
