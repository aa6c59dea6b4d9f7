#!/usr/bin/env python3
import argparse
import random
import sys

CHECK_DIGITS = 80
OP_MUL = 2
OP_FMA = 3
CLS_ZERO, CLS_FINITE, CLS_INF, CLS_QNAN, CLS_SNAN = range(5)
RM_TIES_EVEN, RM_TIES_AWAY, RM_UP, RM_DOWN, RM_ZERO = range(5)
FLAG_INVALID = 1

FORMATS = {
    0: {"p": 16, "qmin": -398, "qmax": 369},
    1: {"p": 34, "qmin": -6176, "qmax": 6111},
}


def bcd(value, digits):
    text = str(value)
    assert len(text) <= digits
    return text.zfill(digits)


class Operand:
    def __init__(self, sign, cls, exp, coef):
        self.sign = sign
        self.cls = cls
        self.exp = exp
        self.coef = coef

    def text(self):
        return f"{self.sign} {self.cls} {self.exp} {bcd(self.coef, 34)}"


def finite(sign, exp, coef):
    return Operand(sign, CLS_FINITE if coef else CLS_ZERO, exp, coef)


def expected_record(op, d128, rmode, a, b, c):
    """Return (cls, sign, flags, pref, digits, exp, more) of the record."""
    fma = op == OP_FMA
    sources = [a, b] + ([c] if fma else [])
    signaling = [s for s in sources if s.cls == CLS_SNAN]
    quiet = [s for s in sources if s.cls == CLS_QNAN]
    if signaling or quiet:
        nan = signaling[0] if signaling else quiet[0]
        return CLS_QNAN, nan.sign, FLAG_INVALID if signaling else 0, 0, nan.coef, 0, 0
    invalid = (CLS_QNAN, 0, FLAG_INVALID, 0, 0, 0, 0)
    prod_sign = a.sign ^ b.sign
    prod_inf = CLS_INF in (a.cls, b.cls)
    if (a.cls == CLS_ZERO and b.cls == CLS_INF) or (a.cls == CLS_INF and b.cls == CLS_ZERO):
        return invalid
    if fma and prod_inf and c.cls == CLS_INF and prod_sign != c.sign:
        return invalid
    if prod_inf:
        return CLS_INF, prod_sign, 0, 0, 0, 0, 0
    if fma and c.cls == CLS_INF:
        return CLS_INF, c.sign, 0, 0, 0, 0, 0

    prod_exp = a.exp + b.exp
    prod = a.coef * b.coef
    if fma:
        base = min(prod_exp, c.exp)
        value = (-1) ** prod_sign * prod * 10 ** (prod_exp - base)
        value += (-1) ** c.sign * c.coef * 10 ** (c.exp - base)
        pref = base
    else:
        base = prod_exp
        value = (-1) ** prod_sign * prod
        pref = prod_exp
    if value == 0:
        if fma and prod_sign != c.sign:
            sign = 1 if rmode == RM_DOWN else 0
        else:
            sign = prod_sign
        return CLS_ZERO, sign, 0, pref, 0, 0, 0
    sign = 1 if value < 0 else 0
    text = str(abs(value))
    stripped = text.rstrip("0")
    magnitude = int(stripped)
    exp = base + len(text) - len(stripped)
    more = 0
    length = len(str(magnitude))
    if length > CHECK_DIGITS:
        cut = length - CHECK_DIGITS
        more = 1
        magnitude //= 10**cut
        exp += cut
    return CLS_FINITE, sign, 0, pref, magnitude, exp, more


# directives: M operation, P and B borrowed passes of vdf_elem and vdf_bin, G idle cycles, F flush
# with the next line
# A finite M result is digits * 10^exp with trailing zeros removed. When the value has more than
# CHECK_DIGITS digits, only the leading ones are kept and more is set, because the cut digits are
# never all zero.
def m_line(op, d128, bid, rmode, a, b, c):
    cls, sign, flags, pref, digits, exp, more = expected_record(op, d128, rmode, a, b, c)
    return (
        f"M {op} {d128} {bid} {rmode} {a.text()} {b.text()} {c.text()} "
        f"{cls} {sign} {flags:x} {pref} {bcd(digits, CHECK_DIGITS)} {exp} {more}"
    )


def p_line(a, b, owner="P"):
    return f"{owner} {bcd(a, 34)} {bcd(b, 17)} {bcd(a * b, 51)}"


class Generator:
    def __init__(self, seed):
        self.rng = random.Random(seed)

    def coef(self, p):
        rng = self.rng
        shape = rng.randrange(8)
        if shape == 0:
            return 10 ** rng.randint(0, p) - 1
        if shape == 1:
            return rng.randint(1, 9) * 10 ** rng.randrange(p)
        if shape == 2:
            return rng.randrange(10 ** rng.randint(1, p)) * 10 ** rng.randrange(4) % 10**p
        if shape == 3:
            return int(str(rng.randint(1, 9)) * rng.randint(1, p))
        return rng.randrange(10 ** rng.randint(1, p))

    def exp(self, d128, spread=None):
        fmt = FORMATS[d128]
        rng = self.rng
        shape = rng.randrange(6)
        if shape == 0:
            return fmt["qmin"]
        if shape == 1:
            return fmt["qmax"]
        if spread is not None:
            return rng.randint(-spread, spread)
        return rng.randint(fmt["qmin"], fmt["qmax"])

    def number(self, d128, spread=40):
        p = FORMATS[d128]["p"]
        return finite(self.rng.randrange(2), self.exp(d128, spread), self.coef(p))

    def special(self, d128):
        rng = self.rng
        p = FORMATS[d128]["p"]
        kind = rng.randrange(5)
        if kind == 0:
            return Operand(rng.randrange(2), CLS_INF, 0, 0)
        if kind == 1:
            return Operand(rng.randrange(2), CLS_QNAN, 0, rng.randrange(10 ** (p - 1)))
        if kind == 2:
            return Operand(rng.randrange(2), CLS_SNAN, 0, rng.randrange(10 ** (p - 1)))
        if kind == 3:
            return finite(rng.randrange(2), self.exp(d128), 0)
        return self.number(d128)

    def operand(self, d128):
        if self.rng.randrange(6) == 0:
            return self.special(d128)
        return self.number(d128, None if self.rng.randrange(3) == 0 else 40)

    def random_op(self):
        rng = self.rng
        d128 = rng.randrange(2)
        op = rng.choice([OP_MUL, OP_FMA])
        a = self.operand(d128)
        b = self.operand(d128)
        c = self.operand(d128) if op == OP_FMA else Operand(0, CLS_ZERO, 0, 0)
        if op == OP_FMA and a.cls == CLS_FINITE and b.cls == CLS_FINITE and rng.randrange(3):
            c = self.addend_near(d128, a, b)
        return m_line(op, d128, rng.randrange(2), rng.randrange(5), a, b, c)

    def addend_near(self, d128, a, b):
        """An addend that cancels the product's leading digits, lies just above or below it,
        or lies far from it."""
        rng = self.rng
        fmt = FORMATS[d128]
        p = fmt["p"]
        prod = a.coef * b.coef
        prod_exp = a.exp + b.exp
        length = len(str(prod))
        shape = rng.randrange(5)
        if shape <= 1:
            keep = rng.randint(1, p)
            cut = length - keep
            coef = prod // 10**cut if cut >= 0 else prod * 10**-cut
            coef = max(0, min(10**p - 1, coef + rng.choice([-1, 0, 0, 1])))
            exp = prod_exp + cut
        elif shape == 2:
            coef = self.coef(p)
            exp = prod_exp + rng.randint(-2 * p - 6, 2 * p + 6)
        else:
            coef = self.coef(p)
            exp = prod_exp + rng.choice([-1, 1]) * rng.randint(2 * p, 20 * p)
        exp = max(fmt["qmin"], min(fmt["qmax"], exp))
        sign = a.sign ^ b.sign ^ (1 if shape <= 1 or rng.randrange(2) else 0)
        return finite(sign, exp, coef)

    def directed_records(self):
        rng = self.rng
        lines = []
        zero = Operand(0, CLS_ZERO, 0, 0)
        for d128 in (0, 1):
            fmt = FORMATS[d128]
            p = fmt["p"]
            nines = 10**p - 1
            one = finite(0, 0, 1)
            inf_pos = Operand(0, CLS_INF, 0, 0)
            inf_neg = Operand(1, CLS_INF, 0, 0)
            qnan = Operand(1, CLS_QNAN, 0, 12345)
            snan = Operand(0, CLS_SNAN, 0, 678)
            for rmode in range(5):
                # exact zeros and their signs
                for sa in (0, 1):
                    for sc in (0, 1):
                        za = finite(sa, -3, 0)
                        zc = finite(sc, 5, 0)
                        lines.append(m_line(OP_FMA, d128, 0, rmode, za, one, zc))
                        lines.append(m_line(OP_MUL, d128, 0, rmode, za, finite(sc, 7, 5), zero))
                a = finite(0, -2, 12345)
                b = finite(1, 1, 678)
                c = finite(0, -1, 12345 * 678)
                lines.append(m_line(OP_FMA, d128, 0, rmode, a, b, c))
            # products at the edges of the exponent range
            for ea in (fmt["qmin"], fmt["qmax"]):
                for eb in (fmt["qmin"], fmt["qmax"]):
                    lines.append(m_line(OP_MUL, d128, 0, 0, finite(0, ea, nines),
                                        finite(1, eb, nines), zero))
                    lines.append(m_line(OP_FMA, d128, 1, 3, finite(0, ea, nines),
                                        finite(0, eb, nines), finite(1, ea, 1)))
            # invalid operations and NaN order
            lines.append(m_line(OP_MUL, d128, 0, 0, finite(1, 3, 0), inf_pos, zero))
            lines.append(m_line(OP_MUL, d128, 0, 0, inf_neg, finite(0, 3, 0), zero))
            lines.append(m_line(OP_FMA, d128, 0, 0, inf_pos, one, inf_neg))
            lines.append(m_line(OP_FMA, d128, 0, 0, inf_neg, one, inf_neg))
            lines.append(m_line(OP_FMA, d128, 0, 0, one, one, inf_neg))
            lines.append(m_line(OP_FMA, d128, 0, 0, finite(0, 0, 0), inf_pos, qnan))
            lines.append(m_line(OP_FMA, d128, 0, 0, finite(0, 0, 0), inf_pos, snan))
            lines.append(m_line(OP_FMA, d128, 0, 0, qnan, snan, snan))
            lines.append(m_line(OP_FMA, d128, 0, 0, qnan, one, Operand(0, CLS_QNAN, 0, 9)))
            lines.append(m_line(OP_MUL, d128, 0, 0, one, snan, zero))
            lines.append(m_line(OP_MUL, d128, 0, 0, inf_neg, qnan, zero))
            # addend far above and far below a full product, both directions
            for sc in (0, 1):
                for gap in (1, 2, 3, p, 2 * p, 2 * p + 1, 2 * p + 2, 2 * p + 3, 3 * p, 500):
                    a = finite(0, 0, nines)
                    lines.append(m_line(OP_FMA, d128, 0, 0, a, a, finite(sc, 2 * p + gap, 1)))
                    lines.append(m_line(OP_FMA, d128, 0, 0, a, a, finite(sc, -gap - p, nines)))
                    lines.append(m_line(OP_FMA, d128, 0, 0, one, one, finite(sc, gap, 1)))
                    lines.append(m_line(OP_FMA, d128, 0, 0, one, one, finite(sc, -gap, nines)))
            # a full addend just above a full product, where an addition carries out of the top
            for sc in (0, 1):
                for gap in range(3 * p + 2):
                    a = finite(0, 0, nines)
                    lines.append(m_line(OP_FMA, d128, 0, 0, a, a, finite(sc, gap, nines)))
            # cancellation down to the last digits of the product
            for _ in range(40):
                a = finite(rng.randrange(2), rng.randint(-30, 30), rng.randrange(10**p))
                b = finite(rng.randrange(2), rng.randint(-30, 30), rng.randrange(10**p))
                prod = a.coef * b.coef
                cut = rng.randint(max(0, len(str(prod)) - p), len(str(prod)))
                c = finite(a.sign ^ b.sign ^ 1, a.exp + b.exp + cut, prod // 10**cut)
                lines.append(m_line(OP_FMA, d128, 0, rng.randrange(5), a, b, c))
        return lines

    def directed_products(self):
        rng = self.rng
        lines = []
        lines.append(p_line(10**34 - 1, 10**17 - 1))
        for pos in range(34):
            for digit in range(10):
                owner = "PB"[digit % 2]
                lines.append(p_line(digit * 10**pos + rng.randrange(10**pos), rng.randrange(10**17), owner))
        for pos in range(17):
            for digit in range(1, 10):
                lines.append(p_line(10**34 - 1, digit * 10**pos))
        for digit_a in range(10):
            for digit_b in range(10):
                lines.append(p_line(int(str(digit_a) * 34), int(str(digit_b) * 17), "PB"[digit_b % 2]))
        return lines

    def directed_wide(self):
        """Decimal128 multiplies whose product uses both passes, checked through the record and,
        with the leading digits cancelled by the addend, down to the last digit."""
        rng = self.rng
        lines = []
        nines = 10**34 - 1
        zero = Operand(0, CLS_ZERO, 0, 0)
        for pos in range(34):
            for digit in range(1, 10):
                a = finite(0, 0, nines)
                b = finite(0, 0, digit * 10**pos + rng.randrange(10**pos))
                lines.append(m_line(OP_MUL, 1, 0, 0, a, b, zero))
                prod = a.coef * b.coef
                c = finite(1, 34, prod // 10**34)
                lines.append(m_line(OP_FMA, 1, 0, 0, a, b, c))
        for pos in range(34):
            a = finite(0, 0, rng.randrange(10**34))
            b = finite(0, 0, rng.randint(1, 9) * 10**pos)
            lines.append(m_line(OP_MUL, 1, 0, 0, a, b, zero))
        a = finite(0, 0, nines)
        lines.append(m_line(OP_MUL, 1, 0, 0, a, a, zero))
        lines.append(m_line(OP_FMA, 1, 0, 0, a, a, finite(1, 34, nines * nines // 10**34)))
        return lines


def interleave(rng, groups):
    lines = []
    pools = [list(g) for g in groups]
    while any(pools):
        pool = rng.choice([p for p in pools if p])
        lines.append(pool.pop(0))
        roll = rng.randrange(40)
        if roll == 0:
            lines.append(f"G {rng.randint(1, 12)}")
        elif roll <= 2:
            lines.append(f"F {rng.randint(0, 6)}")
    return lines


def main():
    sys.set_int_max_str_digits(0)
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=4000)
    args = parser.parse_args()
    gen = Generator(args.seed)
    rng = gen.rng

    lines = []
    # every directed line once without flushes, then mixed traffic with flushes
    lines += gen.directed_products()
    lines += gen.directed_records()
    lines += gen.directed_wide()
    lines.append("G 12")
    randoms = [gen.random_op() for _ in range(args.random)]
    passes = [p_line(rng.randrange(10 ** rng.randint(1, 34)), rng.randrange(10 ** rng.randint(1, 17)),
                     "PB"[index % 2])
              for index in range(args.random // 4)]
    lines += interleave(rng, [randoms, passes])
    lines.append("G 12")
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
