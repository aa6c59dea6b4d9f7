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
B2D_IGNORED = 27
B2D_THRESHOLD = Fraction(11, 10) * 10**B2D_IGNORED
D2B_IGNORED = 19
WINDOW = 18
WORST_COUNT = 40
# one decimal value can be reached from several coefficient lengths, so more are kept
KEEP = 2 * WORST_COUNT
CANDIDATE_DEPTH = 3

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


# convergent multiples inside a range
def candidates(found, low, high):
    result = set()
    for position in range(max(len(found) - CANDIDATE_DEPTH, 0), len(found)):
        step = found[position]
        neighbour = found[position - 1] if position else 0
        first = -(-low // step)
        for multiple in (first, first + 1):
            for offset in (-neighbour, 0, neighbour):
                m = multiple * step + offset
                if low <= m <= high:
                    result.add(m)
    return result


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


def search(items):
    worst = {}
    closest = []
    for item in items:
        check_structure(item)
        lower, found = bound(item["alpha"], item["high"])
        margin = lower * item["grid"] / item["threshold"]
        if item["direction"] not in worst or margin < worst[item["direction"]][0]:
            worst[item["direction"]] = (margin, describe(item))
        if len(closest) == KEEP and -closest[0][0] <= margin:
            continue
        alpha = item["alpha"]
        for m in candidates(found, item["low"], item["high"]):
            gap = distance(m, alpha.numerator, alpha.denominator)
            if gap == 0:
                continue
            assert gap >= lower, (item, m)
            value = gap * item["grid"] / item["threshold"]
            entry = (-value, input_key(item, m))
            if len(closest) < KEEP:
                heapq.heappush(closest, entry)
            elif entry > closest[0]:
                heapq.heapreplace(closest, entry)
    return worst, closest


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


# The bound is tested against every input of the short ranges (the shortest subnormal
# significands and the shortest decimal coefficients), and the best-approximation minimum
# against a scan of 1..2^15 for the constants of a spread of exponents.
def self_test():
    start = time.monotonic()
    short = [item for item in b2d_ranges() if item["e"] == ETINY and item["length"] <= 14]
    short += d2b_ranges(range(1, 5), (QMIN, -330, -308, -1, 0, 22, 23, 300, QMAX))
    for item in short:
        lower, _ = bound(item["alpha"], item["high"])
        actual = brute_minimum(item["alpha"], item["low"], item["high"])
        if actual is not None and actual < lower:
            raise SystemExit(f"search_bin: bound above the minimum at {describe(item)}")

    limit = 2**15
    sample = [item for item in b2d_ranges() if item["e"] % 97 == 0]
    sample += d2b_ranges((16,), range(QMIN, QMAX + 1, 61))
    compared = 0
    for item in sample:
        lower, _ = bound(item["alpha"], limit)
        actual = brute_minimum(item["alpha"], 1, limit)
        if actual is None:
            continue
        if actual != lower:
            raise SystemExit(f"search_bin: bound differs from the scan at {describe(item)}")
        compared += 1
    print(f"self-test: {len(short)} short ranges scanned in full, {compared} constants scanned "
          f"over 1..{limit}, {time.monotonic() - start:.1f} s")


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
            worst, closest = {}, []
            for part_worst, part_closest in pool.map(search, chunks(items, 4 * args.jobs)):
                for name, value in part_worst.items():
                    if name not in worst or value[0] < worst[name][0]:
                        worst[name] = value
                closest += part_closest
            margin, where = worst[direction]
            unique = {}
            for entry in sorted(closest, reverse=True):
                unique.setdefault(render(entry[1]), entry)
            closest = list(unique.values())[:WORST_COUNT]
            for _, key in closest:
                check_record(key)
            lines += [render(key) for _, key in closest]
            status = "pass" if margin >= 1 else "FAIL"
            failed |= margin < 1
            widths.append(smallest_width(margin))
            print(f"{direction}: {len(items)} ranges, worst margin {float(margin):.4g} at {where}, "
                  f"needs KD >= {smallest_width(margin)}, {status}")
            print(f"{direction}: closest committed input at {float(-closest[0][0]):.4g} of the "
                  f"threshold, farthest at {float(-closest[-1][0]):.4g}")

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
