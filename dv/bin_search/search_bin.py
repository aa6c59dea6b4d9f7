#!/usr/bin/env python3
import argparse
import heapq
import math
import multiprocessing
import sys
import time
from fractions import Fraction
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "rtl"))

from gen_vdf_bin_rom import b2d_table, d2b_table, floor_log, load_params  # noqa: E402

PARAMS = load_params(ROOT / "rtl")
KD = PARAMS["BIN_CONST_DIGITS"]
SCALE_W = PARAMS["BIN_SCALE_W"]
B2D_STEP = 2 ** PARAMS["B2D_FINE_W"]
B2D_COARSE_MIN = PARAMS["B2D_COARSE_MIN"]
D2B_STEP = PARAMS["D2B_STEP"]
D2B_EXP10_MIN = PARAMS["D2B_EXP10_MIN"]

# binary64
PREC = 53
EMIN = -1022
ETINY = EMIN - PREC + 1
EMAX = 1023
TOP_EXP = EMAX - PREC + 1
FIELD_BIAS = EMAX + PREC - 1

# decimal64
DIGITS = 16
QMIN = PARAMS["QMIN_D64"]
QMAX = QMIN + 767

# product digits below the rounding record, and the detection thresholds in product units
B2D_IGNORED = PARAMS["B2D_NOISE_DIGITS"]
B2D_THRESHOLD = Fraction(11, 10) * 10**B2D_IGNORED
D2B_IGNORED = PARAMS["D2B_NOISE_DIGITS"]
WINDOW = PARAMS["BIN_WINDOW_DIGITS"]
WORST_COUNT = 40
SCAN_LENGTH = 2**14

OUTPUT = ROOT / "dv" / "tests" / "cases" / "bin_worst.txt"
TWO = Fraction(2)
TEN = Fraction(10)


# convergent denominators up to limit, and whether the expansion ended
def convergents(numerator, denominator, limit):
    numerator %= denominator
    previous, current = 0, 1
    result = [1]
    while numerator:
        term = denominator // numerator
        previous, current = current, term * current + previous
        if current > limit:
            return result, False
        result.append(current)
        denominator, numerator = numerator, denominator - term * numerator
    return result, True


# distance of m n/d to the nearest integer
def distance(m, numerator, denominator):
    rest = m * numerator % denominator
    return Fraction(min(rest, denominator - rest), denominator)


# Smallest nonzero ||m alpha|| over 1 <= m <= limit. When the reduced denominator exceeds limit,
# it is reached at the last convergent denominator (best approximation), and otherwise it is
# 1 / denominator.
def bound(alpha, limit):
    numerator, denominator = alpha.numerator, alpha.denominator
    found, ended = convergents(numerator, denominator, limit)
    if ended:
        return Fraction(1, denominator), found
    return distance(found[-1], numerator, denominator), found


# Smallest (step k + offset) mod modulus over 0 <= k <= count, and a k reaching it. Only the
# first value after each wrap can be a minimum, and those values are again an arithmetic sequence
# modulo the step, so the problem recurses on (step, modulus mod step). Whichever of step and
# modulus - step is smaller becomes the next modulus, so the count halves at every level.
def rising(modulus, step, offset, count):
    if 2 * step > modulus:
        return falling(modulus, modulus - step, offset, count)
    wraps = (step * count + offset) // modulus
    if wraps == 0:
        return offset, 0
    value, index = falling(step, modulus % step, (offset - modulus) % step, wraps - 1)
    if value >= offset:
        return offset, 0
    return value, -((offset - (index + 1) * modulus) // step)


# Smallest (offset - step k) mod modulus over 0 <= k <= count. Here the candidates are the last
# value of each run before a wrap, which is below the step. A run cut off at k = count holds only
# values of at least the step, so it is left out unless no run ends at all.
def falling(modulus, step, offset, count):
    if 2 * step > modulus:
        return rising(modulus, modulus - step, offset, count)
    if step == 0:
        return offset, 0
    runs = -((offset - step * (count + 1)) // modulus)
    if runs <= 0:
        return offset - step * count, count
    value, index = rising(step, modulus % step, offset % step, runs - 1)
    return value, (offset + index * modulus) // step


# Smallest nonzero ||m n/d|| over low <= m <= high as the numerator over d, with an m reaching it,
# or None when every m is on the grid. Both sides of the grid are searched. Multiples of d are on
# the grid and are cut out of the interval, since the design rounds them exactly.
def interval_minimum(alpha, low, high):
    numerator, denominator = alpha.numerator % alpha.denominator, alpha.denominator
    if denominator == 1 or low > high:
        return None
    if high - low + 1 >= denominator:
        inverse = pow(numerator, -1, denominator)
        return 1, low + (inverse - low) % denominator
    zero = -(-low // denominator) * denominator
    parts = [(low, zero - 1), (zero + 1, high)] if zero <= high else [(low, high)]
    best = None
    for first, last in parts:
        if first > last:
            continue
        below = rising(denominator, numerator, first * numerator % denominator, last - first)
        above = rising(denominator, -numerator % denominator, -first * numerator % denominator,
                       last - first)
        for value, index in (below, above):
            if best is None or value < best[0]:
                best = (value, first + index)
    return best


# binary64 to decimal64: x = m 2^e, grid 50u with u the unit of the 18th digit of x
def b2d_ranges():
    scales = [scale for _, _, scale in b2d_table(PARAMS)]
    ranges = []
    for e in range(ETINY, TOP_EXP + 1):
        coarse, fine = divmod(e, B2D_STEP)
        power = scales[coarse - B2D_COARSE_MIN]
        lengths = range(1, PREC + 1) if e == ETINY else (PREC,)
        for length in lengths:
            low, high = 2 ** (length - 1), 2**length - 1
            for decade in range(floor_log(low * TWO**e, 10), floor_log(high * TWO**e, 10) + 1):
                first = max(low, math.ceil(TEN**decade / TWO**e))
                last = min(high, math.ceil(TEN ** (decade + 1) / TWO**e) - 1)
                if first > last:
                    continue
                unit = TEN ** (decade - WINDOW + 1)
                grid = 50 * unit
                ranges.append(dict(direction="b2d", e=e, fine=fine, length=length, decade=decade,
                                   low=first, high=last, alpha=TWO**e / grid,
                                   grid=grid / TEN**power, unit=unit / TEN**power,
                                   error=last * 2**fine, threshold=B2D_THRESHOLD))
    return ranges


# decimal64 to binary64: x = C 10^q, grid h = half an ulp of the binade of x
def d2b_ranges(lengths=range(1, DIGITS + 1), exponents=range(QMIN, QMAX + 1)):
    scales = [scale for _, _, scale in d2b_table(PARAMS)]
    ranges = []
    for length in lengths:
        low, high = 10 ** (length - 1), 10**length - 1
        for q in exponents:
            coarse, fine = divmod(q + length - 1 - D2B_EXP10_MIN, D2B_STEP)
            power = scales[coarse]
            for binade in range(floor_log(low * TEN**q, 2), floor_log(high * TEN**q, 2) + 1):
                first = max(low, math.ceil(TWO**binade / TEN**q))
                last = min(high, math.ceil(TWO ** (binade + 1) / TEN**q) - 1)
                if first > last:
                    continue
                half = TWO ** (max(binade, EMIN) - PREC)
                ranges.append(dict(direction="d2b", q=q, fine=fine, length=length, binade=binade,
                                   low=first, high=last, alpha=TEN**q / half,
                                   grid=half * 10**KD / TWO**power,
                                   error=last * 10 ** (WINDOW - length + fine),
                                   threshold=Fraction(11, 10) * 10 ** (D2B_IGNORED + fine),
                                   ignored=10 ** (D2B_IGNORED + fine)))
    return ranges


# The product lies above the true value by less than the input and the ignored digits lie below
# it, so the threshold must cover both. A b2d window ends above the ignored digits, and the d2b
# grid falls on whole units of N.
def check_structure(item):
    if item["direction"] == "b2d":
        assert item["unit"].denominator == 1 and item["unit"] >= 10**B2D_IGNORED, item
        assert item["threshold"] >= max(10**B2D_IGNORED, item["error"]), item
    else:
        steps = item["grid"] / 10**KD
        assert steps.denominator == 1 and steps >= 2, item
        assert item["error"] < item["ignored"] // 10 and item["threshold"] >= item["ignored"], item


# margin of one distance: the distance to the grid over the threshold, both in units of P
def margin_of(item, gap):
    return Fraction(gap, item["alpha"].denominator) * item["grid"] / item["threshold"]


def search(items):
    results = []
    for index, item in items:
        check_structure(item)
        alpha = item["alpha"]
        lower, _ = bound(alpha, item["high"])
        found = interval_minimum(alpha, item["low"], item["high"])
        if found is not None:
            gap, m = found
            exact = Fraction(gap, alpha.denominator)
            assert item["low"] <= m <= item["high"], (item, m)
            assert distance(m, alpha.numerator, alpha.denominator) == exact, (item, m)
            assert exact >= lower, f"minimum below the bound at {describe(item)}"
        results.append((index, lower * item["grid"] / item["threshold"], found))
    return results


# The closest sources over all ranges, best first. Every interval sits in the queue under its own
# minimum, and taking one source out splits its interval in two. A decimal value reached from
# several coefficient lengths comes out once per length, so sources are told apart by their text.
def closest_sources(items, minima, count):
    queue = [(margin_of(items[index], gap), index, items[index]["low"], items[index]["high"], m)
             for index, (gap, m) in minima.items()]
    heapq.heapify(queue)
    chosen = {}
    while queue and len(chosen) < count:
        value, index, low, high, m = heapq.heappop(queue)
        item = items[index]
        key = input_key(item, m)
        chosen.setdefault(render(key), (value, key))
        for first, last in ((low, m - 1), (m + 1, high)):
            found = interval_minimum(item["alpha"], first, last)
            if found is not None:
                heapq.heappush(queue, (margin_of(item, found[0]), index, first, last, found[1]))
    return list(chosen.values())


def describe(item):
    if item["direction"] == "b2d":
        return f"e={item['e']} significand bits={item['length']} decade={item['decade']}"
    return f"q={item['q']} digits={item['length']} binade={item['binade']}"


def input_key(item, m):
    if item["direction"] == "b2d":
        return ("b2d", m, item["e"])
    return ("d2b", m, item["q"])


# binary64 image of m 2^e
def b64_image(m, e):
    if m >= 2 ** (PREC - 1):
        field, trailing = e + FIELD_BIAS, m - 2 ** (PREC - 1)
    else:
        assert e == ETINY
        field, trailing = 0, m
    assert 0 <= field < 2047 and 0 <= trailing < 2 ** (PREC - 1)
    image = field << (PREC - 1) | trailing
    value = Fraction(trailing + (2 ** (PREC - 1) if field else 0)) * TWO ** (max(field, 1) - FIELD_BIAS)
    assert value == m * TWO**e
    return image


# record of one input against its exact value
def check_record(key):
    direction, m, exponent = key
    if direction == "b2d":
        coarse, fine = divmod(exponent, B2D_STEP)
        _, constant, power = b2d_table(PARAMS)[coarse - B2D_COARSE_MIN]
        coefficient = m * 2**fine
        product = coefficient * constant
        exact = coefficient * TWO ** (B2D_STEP * coarse) / TEN**power
        kept = product - product % 10**B2D_IGNORED
        grid = Fraction(50 * 10 ** (len(str(product)) - WINDOW))
    else:
        length = len(str(m))
        coarse, fine = divmod(exponent + length - 1 - D2B_EXP10_MIN, D2B_STEP)
        _, constant, power = d2b_table(PARAMS)[coarse]
        scaled = m * 10 ** (WINDOW - length + fine)
        product = scaled * constant
        exact = Fraction(m) * TEN**exponent * 10**KD / TWO**power
        kept = product - product % 10 ** (D2B_IGNORED + fine)
        binade = floor_log(Fraction(m) * TEN**exponent, 2)
        grid = TWO ** (max(binade, EMIN) - PREC) * 10**KD / TWO**power
    assert exact < product and product - exact <= (coefficient if direction == "b2d" else scaled)
    assert math.floor(exact / grid) == math.floor(kept / grid), key
    assert (kept / grid).denominator != 1 and (exact / grid).denominator != 1, key


def render(key):
    direction, m, exponent = key
    if direction == "b2d":
        return f"b2d 0x{b64_image(m, exponent):016X}"
    while m % 10 == 0 and exponent < QMAX:
        m, exponent = m // 10, exponent + 1
    assert 0 < m < 10**DIGITS and QMIN <= exponent <= QMAX
    return f"d2b {m}E{exponent}"


# Every distance scales by ten per constant digit while the thresholds stay, so the smallest
# width follows from the worst margin.
def smallest_width(margin):
    return KD - floor_log(margin, 10)


def table_bits(width):
    return {direction: entries * (4 * width + SCALE_W) for direction, entries in
            (("b2d", PARAMS["B2D_ENTRIES"]), ("d2b", PARAMS["D2B_ENTRIES"]))}


def brute_minimum(alpha, low, high):
    numerator, denominator = alpha.numerator, alpha.denominator
    smallest = None
    for m in range(low, high + 1):
        rest = m * numerator % denominator
        rest = min(rest, denominator - rest)
        if rest and (smallest is None or rest < smallest):
            smallest = rest
    return None if smallest is None else Fraction(smallest, denominator)


# The exact minimum is compared with a scan of every source of the short ranges (the shortest
# subnormal significands and the shortest decimal coefficients) and of windows at both ends of a
# spread of ranges, whose constants are long. The bound may not exceed any scanned minimum, and
# over 1..2^15 it must equal the scan. The closest sources of the short ranges must come out in
# the order of the scan.
def self_test():
    start = time.monotonic()
    short = [item for item in b2d_ranges() if item["e"] == ETINY and item["length"] <= 14]
    short += d2b_ranges(range(1, 5), (QMIN, -330, -308, -1, 0, 22, 23, 300, QMAX))
    sample = [item for item in b2d_ranges() if item["e"] % 97 == 0]
    sample += d2b_ranges((16,), range(QMIN, QMAX + 1, 61))

    intervals = [(item, item["low"], item["high"]) for item in short]
    for item in sample:
        intervals.append((item, item["low"], min(item["high"], item["low"] + SCAN_LENGTH)))
        intervals.append((item, max(item["low"], item["high"] - SCAN_LENGTH), item["high"]))
    on_grid = 0
    for item, low, high in intervals:
        alpha = item["alpha"]
        lower, _ = bound(alpha, item["high"])
        actual = brute_minimum(alpha, low, high)
        found = interval_minimum(alpha, low, high)
        exact = None if found is None else Fraction(found[0], alpha.denominator)
        where = f"{describe(item)} m={low}..{high}"
        if exact != actual:
            raise SystemExit(f"search_bin: exact minimum differs from the scan at {where}")
        if found is not None:
            m = found[1]
            if not low <= m <= high or distance(m, alpha.numerator, alpha.denominator) != exact:
                raise SystemExit(f"search_bin: m={m} does not reach the minimum at {where}")
        if actual is not None and actual < lower:
            raise SystemExit(f"search_bin: bound above the minimum at {where}")
        on_grid += high // alpha.denominator >= -(-low // alpha.denominator)

    for direction in ("b2d", "d2b"):
        items = [item for item in short if item["direction"] == direction]
        minima, scanned = {}, {}
        for index, item in enumerate(items):
            alpha = item["alpha"]
            found = interval_minimum(alpha, item["low"], item["high"])
            if found is not None:
                minima[index] = found
            for m in range(item["low"], item["high"] + 1):
                rest = m * alpha.numerator % alpha.denominator
                if rest:
                    gap = min(rest, alpha.denominator - rest)
                    scanned.setdefault(render(input_key(item, m)), margin_of(item, gap))
        chosen = [value for value, _ in closest_sources(items, minima, WORST_COUNT)]
        if chosen != sorted(scanned.values())[:WORST_COUNT]:
            raise SystemExit(f"search_bin: closest {direction} sources of the short ranges differ "
                             "from the scan")

    limit = 2**15
    compared = 0
    for item in sample:
        lower, _ = bound(item["alpha"], limit)
        actual = brute_minimum(item["alpha"], 1, limit)
        if actual is None:
            continue
        if actual != lower:
            raise SystemExit(f"search_bin: bound differs from the scan at {describe(item)}")
        compared += 1
    print(f"self-test: {len(short)} short ranges and {len(intervals) - len(short)} windows of "
          f"{SCAN_LENGTH + 1} sources scanned ({on_grid} holding grid points), {compared} "
          f"constants scanned over 1..{limit}, {time.monotonic() - start:.1f} s")


def chunks(items, count):
    return [items[index::count] for index in range(count)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--output", default=str(OUTPUT))
    parser.add_argument("--no-self-test", action="store_true")
    args = parser.parse_args()

    start = time.monotonic()
    if not args.no_self_test:
        self_test()

    ranges = {"b2d": b2d_ranges(), "d2b": d2b_ranges()}
    lines = [f"# Generated by dv/bin_search/search_bin.py (make bin-search), KD={KD}."]
    failed = False
    widths = []
    with multiprocessing.Pool(args.jobs) as pool:
        for direction, items in ranges.items():
            minima, bound_margin = {}, None
            for part in pool.map(search, chunks(list(enumerate(items)), 4 * args.jobs)):
                for index, lower, found in part:
                    if bound_margin is None or lower < bound_margin:
                        bound_margin = lower
                    if found is not None:
                        minima[index] = found
            worst_index = min(minima, key=lambda index: margin_of(items[index], minima[index][0]))
            worst = margin_of(items[worst_index], minima[worst_index][0])

            closest = closest_sources(items, minima, WORST_COUNT)
            assert len(closest) == WORST_COUNT and closest[0][0] == worst, direction
            for _, key in closest:
                check_record(key)
            lines += [render(key) for _, key in closest]

            status = "pass" if worst >= 1 else "FAIL"
            failed |= worst < 1
            widths.append(smallest_width(worst))
            print(f"{direction}: {len(items)} ranges, {len(items) - len(minima)} of them wholly "
                  f"on the grid, convergent bound {float(bound_margin):.4g}")
            where = describe(items[worst_index])
            print(f"{direction}: worst margin {float(worst):.4g} at {where}, "
                  f"{render(closest[0][1])}, needs KD >= {smallest_width(worst)}, {status}")
            print(f"{direction}: farthest committed source at {float(closest[-1][0]):.4g} of the "
                  f"threshold, {render(closest[-1][1])}")

    for width in sorted({KD, max(widths)}, reverse=True):
        bits = table_bits(width)
        print(f"tables at KD={width}: b2d {bits['b2d']} bits, d2b {bits['d2b']} bits, "
              f"total {sum(bits.values())} bits")
    Path(args.output).parent.mkdir(parents=True, exist_ok=True)
    Path(args.output).write_text("\n".join(lines) + "\n")
    print(f"wrote {len(lines) - 1} inputs to {args.output}, {time.monotonic() - start:.1f} s")
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
