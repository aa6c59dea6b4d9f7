#!/usr/bin/env python3
import argparse
import random
import sys
from math import isqrt

OP_DIV, OP_SQRT, OP_REM = 4, 5, 6
CLS_ZERO, CLS_FINITE, CLS_INF, CLS_QNAN, CLS_SNAN = range(5)
FLAG_INVALID, FLAG_DIVZERO = 1, 2

FORMATS = {
    0: {"p": 16, "qmin": -398, "qmax": 369, "latency": 24},
    1: {"p": 34, "qmin": -6176, "qmax": 6111, "latency": 44},
}
COEF_DIGITS = 34
REF_DIGITS = 40


class Operand:
    def __init__(self, sign, cls, exp, coef):
        self.sign = sign
        self.cls = cls
        self.exp = exp
        self.coef = coef

    def nan(self):
        return self.cls in (CLS_QNAN, CLS_SNAN)


def finite(sign, exp, coef):
    return Operand(sign, CLS_FINITE if coef else CLS_ZERO, exp, coef)


def bcd(value, digits):
    text = str(value)
    assert len(text) <= digits, (value, digits)
    return text.rjust(digits, "0")


# num/den * 10^exp truncated to at least keep digits, and whether that is exact
def truncated(num, den, exp, keep):
    shift = keep + len(str(den)) - len(str(num))
    while True:
        scaled = num * 10**shift if shift >= 0 else num // 10 ** (-shift)
        quotient, rest = divmod(scaled, den)
        if len(str(quotient)) >= keep:
            break
        shift += 1
    exact = rest == 0 and (shift >= 0 or num % 10 ** (-shift) == 0)
    return quotient, exp - shift, exact


def root_truncated(coef, exp, keep):
    half, odd = divmod(exp, 2)
    radicand = coef * 10**odd
    shift = 0
    while True:
        root = isqrt(radicand * 10 ** (2 * shift))
        if len(str(root)) >= keep:
            break
        shift += 1
    exact = root * root == radicand * 10 ** (2 * shift)
    return root, half - shift, exact


# class, sign, flags, preferred exponent, and the value as (digits, exponent, exact)
def expected(op, fmt, a, b):
    cfg = FORMATS[fmt]
    keep = cfg["p"] + 4
    sources = [a] if op == OP_SQRT else [a, b]
    signaling = [s for s in sources if s.cls == CLS_SNAN]
    quiet = [s for s in sources if s.cls == CLS_QNAN]
    if signaling or quiet:
        pick = signaling[0] if signaling else quiet[0]
        flags = FLAG_INVALID if signaling else 0
        return pick.cls, pick.sign, flags, 0, (pick.coef, 0, True)
    invalid = (CLS_QNAN, 0, FLAG_INVALID, 0, (0, 0, True))
    if op == OP_DIV:
        sign = a.sign ^ b.sign
        if a.cls == CLS_INF:
            return invalid if b.cls == CLS_INF else (CLS_INF, sign, 0, 0, (0, 0, True))
        if b.cls == CLS_INF:
            return CLS_ZERO, sign, 0, cfg["qmin"], (0, 0, True)
        if b.cls == CLS_ZERO:
            if a.cls == CLS_ZERO:
                return invalid
            return CLS_INF, sign, FLAG_DIVZERO, 0, (0, 0, True)
        pref = a.exp - b.exp
        if a.cls == CLS_ZERO:
            return CLS_ZERO, sign, 0, pref, (0, 0, True)
        return CLS_FINITE, sign, 0, pref, truncated(a.coef, b.coef, pref, keep)
    if op == OP_SQRT:
        if a.cls == CLS_INF:
            return invalid if a.sign else (CLS_INF, 0, 0, 0, (0, 0, True))
        pref = a.exp // 2
        if a.cls == CLS_ZERO:
            return CLS_ZERO, a.sign, 0, pref, (0, 0, True)
        if a.sign:
            return invalid
        return CLS_FINITE, 0, 0, pref, root_truncated(a.coef, a.exp, keep)
    if a.cls == CLS_INF or b.cls == CLS_ZERO:
        return invalid
    if b.cls == CLS_INF:
        return a.cls, a.sign, 0, a.exp, (a.coef, a.exp, True)
    pref = min(a.exp, b.exp)
    if a.exp >= b.exp:
        x, y = a.coef * 10 ** (a.exp - b.exp), b.coef
    else:
        x, y = a.coef, b.coef * 10 ** (b.exp - a.exp)
    quotient, rest = divmod(x, y)
    sign = a.sign
    if 2 * rest > y or (2 * rest == y and quotient % 2 == 1):
        rest = y - rest
        sign ^= 1
    return (CLS_FINITE if rest else CLS_ZERO), sign, 0, pref, (rest, pref, True)


def cycle_bound(op, fmt, a, b):
    cfg = FORMATS[fmt]
    if op != OP_REM or a.cls != CLS_FINITE or b.cls != CLS_FINITE:
        return cfg["latency"]
    if a.exp >= b.exp:
        quotient = a.coef * 10 ** (a.exp - b.exp) // b.coef
    else:
        quotient = a.coef // (b.coef * 10 ** (b.exp - a.exp))
    digits = len(str(quotient)) if quotient else 0
    return cfg["latency"] + max(0, digits - cfg["p"])


class Generator:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.lines = []

    def coef(self, fmt, style=None):
        rng = self.rng
        p = FORMATS[fmt]["p"]
        style = style or rng.choice(["full", "full", "short", "nines", "runs", "one"])
        if style == "full":
            return rng.randrange(10 ** (p - 1), 10**p)
        if style == "short":
            return rng.randrange(1, 10 ** rng.randint(1, p))
        if style == "nines":
            return 10 ** rng.randint(1, p) - 1
        if style == "runs":
            text = "".join(rng.choice("09") * rng.randint(1, 6) for _ in range(p))[:p]
            return int(text) or 1
        return 10 ** rng.randint(0, p - 1)

    def exponent(self, fmt, spread=None):
        cfg = FORMATS[fmt]
        if spread is None:
            spread = self.rng.choice([10, 40, None])
        if spread is None:
            return self.rng.randint(cfg["qmin"], cfg["qmax"])
        return self.rng.randint(-spread, spread)

    def emit(self, op, fmt, a, b, label="-", delay=0, flush=(0, 0)):
        cls, sign, flags, pref, (digits, exp, exact) = expected(op, fmt, a, b)
        bound = cycle_bound(op, fmt, a, b)
        fields = [
            label,
            op,
            fmt,
            self.rng.randint(0, 4),
            a.sign,
            a.cls,
            a.exp,
            bcd(a.coef, COEF_DIGITS),
            b.sign,
            b.cls,
            b.exp,
            bcd(b.coef, COEF_DIGITS),
            cls,
            sign,
            flags,
            pref,
            int(exact),
            exp,
            bcd(digits, REF_DIGITS),
            bound,
            delay,
            flush[0],
            flush[1],
        ]
        self.lines.append(" ".join(str(field) for field in fields))

    def delay(self):
        return self.rng.choice([0, 0, 0, 1, 2, 5, 13])

    def random_operand(self, fmt):
        return finite(self.rng.randint(0, 1), self.exponent(fmt), self.coef(fmt))

    def random_cases(self, count):
        rng = self.rng
        for _ in range(count):
            fmt = rng.randint(0, 1)
            op = rng.choice([OP_DIV, OP_DIV, OP_SQRT, OP_REM])
            a = self.random_operand(fmt)
            b = self.random_operand(fmt)
            if op == OP_SQRT:
                a.sign = 0 if rng.random() < 0.9 else 1
            flush = (0, 0)
            if rng.random() < 0.1:
                flush = (2, rng.randint(0, 30))
            self.emit(op, fmt, a, b, delay=self.delay(), flush=flush)

    def structured_cases(self):
        rng = self.rng
        for fmt in (0, 1):
            p = FORMATS[fmt]["p"]
            cfg = FORMATS[fmt]
            nines = 10**p - 1
            tiny = cfg["qmin"]
            # all nines and powers of ten
            for x, y in [(nines, nines), (nines, 1), (1, nines), (10 ** (p - 1), nines),
                         (nines, 10 ** (p - 1)), (1, 3), (2, 3), (1, 7), (10**p - 2, nines)]:
                for op in (OP_DIV, OP_REM):
                    self.emit(op, fmt, finite(0, 0, x), finite(0, 0, y))
                self.emit(OP_SQRT, fmt, finite(0, 0, x), finite(0, 0, 1))
                self.emit(OP_SQRT, fmt, finite(0, 1, x), finite(0, 0, 1))
            # quotients with long runs of nines and zeros
            for k in range(1, p):
                self.emit(OP_DIV, fmt, finite(0, 0, 1), finite(1, 0, 10**k - 1))
                self.emit(OP_DIV, fmt, finite(0, 0, 1), finite(0, 0, 10**k + 1))
                self.emit(OP_DIV, fmt, finite(0, 3, 10**k - 1), finite(0, 0, 10**k))
                self.emit(OP_DIV, fmt, finite(0, 0, 10 ** (p - 1) - 1), finite(0, 0, 10 ** (k - 1)))
            # exact quotients with trailing zeros
            for _ in range(60):
                q = rng.randrange(1, 10 ** rng.randint(1, p // 2)) * 10 ** rng.randint(0, 4)
                y = rng.randrange(1, 10 ** rng.randint(1, p // 2))
                if len(str(q * y)) > p:
                    continue
                self.emit(OP_DIV, fmt, finite(rng.randint(0, 1), self.exponent(fmt, 20), q * y),
                          finite(rng.randint(0, 1), self.exponent(fmt, 20), y))
            # subnormal and unnormalized operands
            for _ in range(60):
                a = finite(rng.randint(0, 1), tiny + rng.randint(0, 3), self.coef(fmt, "short"))
                b = finite(rng.randint(0, 1), rng.choice([tiny, cfg["qmax"], 0]), self.coef(fmt))
                op = rng.choice([OP_DIV, OP_SQRT, OP_REM])
                if op == OP_SQRT:
                    a.sign = 0
                self.emit(op, fmt, a, b)
                self.emit(OP_DIV, fmt, b, a)
            # square roots of perfect squares, at even and odd exponents
            for _ in range(60):
                root = rng.randrange(1, 10 ** rng.randint(1, p // 2))
                square = root * root * 10 ** rng.randint(0, 2)
                if len(str(square)) > p:
                    continue
                self.emit(OP_SQRT, fmt, finite(0, self.exponent(fmt), square), finite(0, 0, 1))
            # remainders with ties, quotients odd and even
            for _ in range(60):
                y = 2 * rng.randrange(1, 10 ** rng.randint(1, p // 2))
                n = rng.randrange(0, 10 ** rng.randint(1, p // 2))
                x = n * y + y // 2
                if len(str(x)) > p:
                    continue
                e = self.exponent(fmt, 20)
                self.emit(OP_REM, fmt, finite(rng.randint(0, 1), e, x),
                          finite(rng.randint(0, 1), e, y))
                self.emit(OP_REM, fmt, finite(0, e + 1, x), finite(0, e + 1, y))
            # remainders around p integer-quotient digits
            for shift in range(-4, p + 4):
                x = self.coef(fmt, "full")
                y = self.coef(fmt, "full")
                self.emit(OP_REM, fmt, finite(0, shift, x), finite(1, 0, y))
                self.emit(OP_REM, fmt, finite(1, 0, x), finite(0, shift, y))
            # long remainders, the largest exponent difference last
            for _ in range(4):
                self.emit(OP_REM, fmt, finite(0, rng.randint(0, cfg["qmax"]), self.coef(fmt)),
                          finite(1, rng.randint(cfg["qmin"], 0), self.coef(fmt)))
            self.emit(OP_REM, fmt, finite(0, cfg["qmax"], nines), finite(0, cfg["qmin"], 1),
                      label=f"rem_longest_{'d128' if fmt else 'd64'}")
            self.emit(OP_REM, fmt, finite(0, cfg["qmax"], nines), finite(0, cfg["qmin"], 7),
                      label="-", flush=(1, 500))
            # the slowest divide and square root
            self.emit(OP_DIV, fmt, finite(0, 0, nines), finite(0, 0, 10 ** (p - 1) + 1),
                      label=f"div_{'d128' if fmt else 'd64'}")
            self.emit(OP_SQRT, fmt, finite(0, 1, nines), finite(0, 0, 1),
                      label=f"sqrt_{'d128' if fmt else 'd64'}")
            self.emit(OP_REM, fmt, finite(0, p - 1, nines), finite(0, 0, 10 ** (p - 1) + 1),
                      label=f"rem_p_digits_{'d128' if fmt else 'd64'}")

    def special_cases(self):
        rng = self.rng
        for fmt in (0, 1):
            p = FORMATS[fmt]["p"]
            values = [
                Operand(0, CLS_ZERO, 5, 0),
                Operand(1, CLS_ZERO, -7, 0),
                Operand(0, CLS_INF, 0, 0),
                Operand(1, CLS_INF, 0, 0),
                Operand(0, CLS_QNAN, 0, rng.randrange(10 ** (p - 1))),
                Operand(1, CLS_SNAN, 0, rng.randrange(10 ** (p - 1))),
                Operand(1, CLS_QNAN, 0, 0),
                finite(0, 3, 12345),
                finite(1, -2, 7),
            ]
            for op in (OP_DIV, OP_SQRT, OP_REM):
                for a in values:
                    for b in values:
                        self.emit(op, fmt, a, b)

    def flush_sweep(self):
        for fmt in (0, 1):
            p = FORMATS[fmt]["p"]
            latency = FORMATS[fmt]["latency"]
            for at in range(0, latency + 2):
                self.emit(OP_DIV, fmt, finite(0, 0, 10**p - 1), finite(0, 0, 3), flush=(1, at))
                self.emit(OP_SQRT, fmt, finite(0, 0, 2), finite(0, 0, 1), flush=(1, at),
                          delay=3)
                self.emit(OP_REM, fmt, finite(0, 5, 10**p - 1), finite(0, 0, 7), flush=(1, at))
                self.emit(OP_DIV, fmt, Operand(0, CLS_INF, 0, 0), finite(0, 0, 3), flush=(1, at),
                          delay=at % 3)


def main():
    sys.set_int_max_str_digits(0)
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=3000)
    args = parser.parse_args()
    gen = Generator(args.seed)
    gen.special_cases()
    gen.structured_cases()
    gen.flush_sweep()
    gen.random_cases(args.count)
    with open(args.out, "w") as handle:
        handle.write("\n".join(gen.lines) + "\n")


if __name__ == "__main__":
    main()
