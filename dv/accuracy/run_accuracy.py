#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import random
import struct
import subprocess
import sys
import time
from decimal import ROUND_CEILING, ROUND_DOWN, ROUND_FLOOR, ROUND_HALF_EVEN, ROUND_HALF_UP, Context, Decimal, Inexact

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from check_model import FORMATS, decode, encode, from_decimal, to_decimal  # noqa: E402

EXP, LN, LOG10, EXP10 = 0x18, 0x19, 0x1A, 0x1B
FROM_B64, TO_B64 = 0x2C, 0x2D
FUNCTIONS = {EXP: "exp", LN: "ln", LOG10: "log10", EXP10: "exp10"}

# share of each region in the arguments of every function and format
REGIONS = [("domain", 0.345), ("near 1", 0.20), ("near 0", 0.15), ("large", 0.15),
           ("threshold", 0.15), ("special", 0.005)]

WIDE = Context(prec=120, Emax=10**8, Emin=-(10**8), traps=[])
LN10 = WIDE.ln(Decimal(10))
LOG10_HALF = WIDE.log10(Decimal("0.5"))
LN_HALF = WIDE.ln(Decimal("0.5"))


def thresholds(fmt, op):
    """Arguments where exp or 10^x reaches overflow, the subnormal range, the smallest
    subnormal and a zero under roundTiesToEven."""
    powers = [Decimal(fmt.emax + 1), Decimal(fmt.emin), Decimal(fmt.qmin),
              WIDE.add(LOG10_HALF, fmt.qmin)]
    if op == EXP10:
        return powers
    return [WIDE.multiply(LN10, power) for power in powers]


def digits(rng, count):
    return rng.randrange(10 ** (count - 1), 10**count)


def cut(fmt, number):
    """The argument rounded to the format, kept inside its exponent range."""
    ctx = fmt.context(ROUND_HALF_EVEN)
    return ctx.create_decimal(number)


def random_value(rng, fmt, sign, adjusted, length=None):
    length = length or rng.choice([fmt.p, fmt.p, rng.randint(1, fmt.p)])
    exponent = adjusted - length + 1
    exponent = max(fmt.qmin, min(fmt.qmax, exponent))
    return Decimal((sign, tuple(int(c) for c in str(digits(rng, length))), exponent))


def near(rng, fmt, centre, low_digit):
    """centre moved by a random amount below 10^low_digit of either sign."""
    length = rng.randint(1, fmt.p)
    shift = Decimal((rng.randrange(2), tuple(int(c) for c in str(digits(rng, length))),
                     low_digit - length))
    return cut(fmt, WIDE.add(centre, shift))


def special_argument(rng, fmt, op):
    sign = rng.randrange(2)
    choice = rng.randrange(6)
    if choice == 0:
        return ("F", sign, 0, rng.randint(-20, 20))
    if choice == 1:
        return ("I", sign)
    if choice == 2:
        return ("N", sign, rng.randrange(10 ** (fmt.p - 1)), rng.random() < 0.5)
    n = rng.randint(-(fmt.emax - 1), fmt.emax)
    if op == EXP:
        return ("F", sign, 0, rng.randint(-20, 20))
    if op == EXP10:
        scale = rng.randint(0, 3)
        return ("F", int(n < 0), abs(n) * 10**scale, -scale)
    if op == LOG10 or choice == 3:
        scale = max(0, n - fmt.qmax)
        return ("F", 0, 10**scale, n - scale)
    return ("F", 1, digits(rng, rng.randint(1, fmt.p)), rng.randint(-30, 30))


def draw(rng, fmt, op, region):
    """One argument of op in region, as a decoded tuple."""
    exponential = op in (EXP, EXP10)
    if region == "special":
        return special_argument(rng, fmt, op)
    if region == "domain":
        if exponential:
            top = len(str(int(abs(thresholds(fmt, op)[3])))) - 1
            value = random_value(rng, fmt, rng.randrange(2), rng.randint(-fmt.p - 3, top))
        else:
            value = random_value(rng, fmt, 0, rng.randint(fmt.emin - fmt.p + 1, fmt.emax))
    elif region == "near 1":
        value = near(rng, fmt, Decimal(1), -rng.randint(1, fmt.p))
    elif region == "near 0":
        if exponential:
            value = random_value(rng, fmt, rng.randrange(2), -rng.randint(1, fmt.p + 6))
        else:
            value = random_value(rng, fmt, 0, rng.randint(fmt.emin - fmt.p + 1, fmt.emin + 24))
    elif region == "large":
        if exponential:
            edge = int(abs(thresholds(fmt, op)[3]))
            value = cut(fmt, Decimal(rng.uniform(10, edge * 1.02)) * (1 - 2 * rng.randrange(2)))
        else:
            value = random_value(rng, fmt, 0, rng.randint(fmt.emax - 24, fmt.emax))
    else:
        if exponential:
            centre = rng.choice(thresholds(fmt, op))
        else:
            # next to the largest number, the subnormal threshold and powers of ten
            centre = rng.choice([Decimal((0, (1,), fmt.emax + 1)), Decimal((0, (1,), fmt.emin)),
                                 Decimal((0, (1,), rng.randint(fmt.emin, fmt.emax)))])
        value = near(rng, fmt, centre, centre.adjusted() - rng.randint(1, fmt.p + 2))
        if not exponential and value > Decimal((0, (9,) * fmt.p, fmt.qmax)):
            value = Decimal((0, (9,) * fmt.p, fmt.qmax))
    return from_decimal(value)


def exact_result(fmt, op, arg):
    """The manual's result for a special or exact argument, or None."""
    if arg[0] == "N":
        return ("N", arg[1], arg[2] % 10 ** (fmt.p - 1), False)
    exponential = op in (EXP, EXP10)
    if exponential:
        if arg[0] == "I":
            return ("F", 0, 0, 0) if arg[1] else ("I", 0)
        if arg[2] == 0:
            return ("F", 0, 1, 0)
        number = to_decimal(arg)
        if op == EXP10 and number == number.to_integral_value():
            n = int(number)
            if n < fmt.qmin or n > fmt.emax:
                return None
            zeros = min(max(n, 0), fmt.p - 1)
            return ("F", 0, 10**zeros, n - zeros)
        return None
    if arg[0] == "F" and arg[2] == 0:
        return ("I", 1)
    if arg[1]:
        return ("N", 0, 0, False)
    if arg[0] == "I":
        return ("I", 0)
    text = str(arg[2])
    if text.strip("0") == "1":
        n = len(text) - 1 + arg[3]
        if n == 0:
            return ("F", 0, 0, 0)
        if op == LOG10:
            return ("F", int(n < 0), abs(n), 0)
    return None


def evaluate(fmt, op, number, precision):
    ctx = Context(prec=precision, Emax=10**8, Emin=-(10**8), rounding=ROUND_HALF_EVEN, traps=[])
    if op == EXP:
        return ctx.exp(number)
    if op == LN:
        return ctx.ln(number)
    if op == LOG10:
        return ctx.log10(number)
    wider = Context(prec=precision + 20, Emax=10**8, Emin=-(10**8), traps=[])
    return ctx.exp(wider.multiply(number, wider.ln(Decimal(10))))


def neighbours(fmt, op, arg):
    """Correctly rounded result under roundTiesToEven and the two neighbours of the exact value."""
    number = to_decimal(arg)
    precision = fmt.p + 25
    while True:
        value = evaluate(fmt, op, number, precision)
        # exp and ln are correctly rounded at this precision, and 10^x carries one more rounding
        slack = Decimal((0, (3,), value.adjusted() - precision + 1))
        exact = Context(prec=precision + 10, Emax=10**8, Emin=-(10**8), traps=[])
        ends = (exact.subtract(value, slack), exact.add(value, slack))
        rounded = []
        for mode in (ROUND_HALF_EVEN, ROUND_FLOOR, ROUND_CEILING):
            pair = [from_decimal(fmt.context(mode).create_decimal(end)) for end in ends]
            rounded.append(pair)
        if all(pair[0] == pair[1] for pair in rounded):
            return tuple(pair[0] for pair in rounded)
        if precision > 400:
            raise RuntimeError(f"undecided {FUNCTIONS[op]} {number}")
        precision *= 2


def expected(item):
    index, op, fmt_index, arg = item
    fmt = FORMATS[fmt_index]
    exact = exact_result(fmt, op, arg)
    if exact is not None:
        return index, "special", (exact,)
    return index, "rounded", neighbours(fmt, op, arg)


def generate(seed, d64_count, d128_count):
    rng = random.Random(seed)
    items = []
    for family, count in ((0, d64_count), (2, d128_count)):
        cells = [(op, family + encoding) for op in FUNCTIONS for encoding in (0, 1)]
        for cell_index, (op, fmt_index) in enumerate(cells):
            fmt = FORMATS[fmt_index]
            share = count // len(cells) + (1 if cell_index < count % len(cells) else 0)
            taken = 0
            for position, (region, fraction) in enumerate(REGIONS):
                amount = share - taken if position == len(REGIONS) - 1 else round(share * fraction)
                taken += amount
                for _ in range(amount):
                    items.append((len(items), op, fmt_index, draw(rng, fmt, op, region), region))
    return items


def text_of(value):
    if value[0] == "I":
        return "-Infinity" if value[1] else "Infinity"
    if value[0] == "N":
        return f"{'-' if value[1] else ''}{'s' if value[3] else ''}NaN{value[2]}"
    return str(to_decimal(value))


def run_shard(tb, build, shard, seed):
    vectors = os.path.join(build, f"vectors_{shard}.txt")
    results = os.path.join(build, f"results_{shard}.txt")
    log = os.path.join(build, f"shard_{shard}.log")
    command = [tb, "+test=accuracy", f"+seed={seed}", f"+verilator+seed+{seed}",
               "+verilator+rand+reset+2", f"+vectors={vectors}", f"+results={results}"]
    with open(log, "w") as handle:
        return subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT)


# binary64 conversions, with expected values from Python alone

DIRECTIONS = [ROUND_HALF_EVEN, ROUND_HALF_UP, ROUND_CEILING, ROUND_FLOOR, ROUND_DOWN]
DIRECTION_NAMES = ["ties to even", "ties to away", "toward positive", "toward negative", "toward zero"]
B64_MAX = 0x7FEFFFFFFFFFFFFF
B64_INF = 0x7FF0000000000000


def draw_binary64(rng):
    """A finite binary64 image over every exponent, some of them short decimals or integers."""
    sign = rng.randrange(2) << 63
    pick = rng.random()
    if pick < 0.8:
        biased = rng.randrange(2047)
        return sign | biased << 52 | rng.getrandbits(52)
    if pick < 0.9:
        value = float(Decimal((0, tuple(int(c) for c in str(rng.randrange(1, 10 ** rng.randint(1, 17)))),
                                rng.randint(-330, 300))))
        return sign | struct.unpack("<Q", struct.pack("<d", value))[0]
    if pick < 0.99:
        return sign | struct.unpack("<Q", struct.pack("<d", float(rng.randrange(1, 1 << 53))))[0]
    return sign


def draw_decimal64(rng):
    """(sign, coefficient, exponent) over every exponent, half of them inside the binary64 range."""
    length = rng.choice([16, 16, rng.randint(1, 16)])
    coefficient = rng.randrange(10 ** (length - 1), 10**length)
    if rng.random() < 0.01:
        coefficient = 0
    if rng.random() < 0.5:
        exponent = rng.randint(-398, 369)
    else:
        exponent = rng.randint(-340, 308) - length + 1
    return rng.randrange(2), coefficient, max(-398, min(369, exponent))


def generate_bin(seed, from_count, to_count):
    rng = random.Random(seed)
    items = []
    for _ in range(from_count):
        items.append((len(items), FROM_B64, rng.randrange(2), rng.randrange(5), draw_binary64(rng)))
    for _ in range(to_count):
        fmt_index = rng.randrange(2)
        value = ("F",) + draw_decimal64(rng)
        items.append((len(items), TO_B64, fmt_index, rng.randrange(5), encode(FORMATS[fmt_index], value)))
    return items


def from_binary64(image, rounding):
    """The decimal64 result as (sign, coefficient, exponent): an exact result with the exponent
    closest to 0 that its coefficient allows, an inexact one with 16 digits."""
    value = struct.unpack("<d", struct.pack("<Q", image))[0]
    ctx = Context(prec=16, Emax=10**6, Emin=-(10**6), rounding=DIRECTIONS[rounding], traps=[])
    number = ctx.create_decimal_from_float(value)
    # the exact value keeps its own exponent, which is 0 for an integer and the shortest
    # fraction otherwise, and a longer integer loses only zeros to the 16 digits
    if ctx.flags[Inexact]:
        assert len(number.as_tuple().digits) == 16
    return from_decimal(number)


def to_binary64(sign, coefficient, exponent, rounding):
    """The binary64 image of (-1)^sign * coefficient * 10^exponent, correctly rounded."""
    if coefficient == 0:
        return sign << 63
    numerator = coefficient * 10 ** max(exponent, 0)
    denominator = 10 ** max(-exponent, 0)

    # scale to 53 significant bits, or to the subnormal step
    shift = numerator.bit_length() - denominator.bit_length() - 53
    while True:
        low = numerator << max(-shift, 0)
        high = denominator << max(shift, 0)
        if low >= high << 53:
            shift += 1
        elif low < high << 52:
            shift -= 1
        else:
            break
    shift = max(shift, -1074)
    low = numerator << max(-shift, 0)
    high = denominator << max(shift, 0)
    significand, remainder = divmod(low, high)

    if remainder == 0:
        up = False
    elif rounding == 0:
        up = 2 * remainder > high or (2 * remainder == high and significand & 1 == 1)
    elif rounding == 1:
        up = 2 * remainder >= high
    elif rounding == 2:
        up = sign == 0
    elif rounding == 3:
        up = sign == 1
    else:
        up = False
    if up:
        significand += 1
        if significand == 1 << 53:
            significand >>= 1
            shift += 1

    if shift > 971:
        infinite = rounding in (0, 1) or (rounding == 2 and sign == 0) or (rounding == 3 and sign == 1)
        return sign << 63 | (B64_INF if infinite else B64_MAX)
    if significand < 1 << 52:
        return sign << 63 | significand
    return sign << 63 | (shift + 1075) << 52 | (significand - (1 << 52))


def bin_expected(item):
    index, op, fmt_index, rounding, image = item
    if op == FROM_B64:
        return from_binary64(image, rounding)
    _, sign, coefficient, exponent = decode(FORMATS[fmt_index], image)
    return to_binary64(sign, coefficient, exponent, rounding)


def bin_text(op, fmt_index, image):
    if op == FROM_B64:
        return f"{image:016x} ({struct.unpack('<d', struct.pack('<Q', image))[0]!r})"
    return f"{image:016x} ({text_of(decode(FORMATS[fmt_index], image))})"


def run_bin_shard(tb, build, shard, seed):
    vectors = os.path.join(build, f"bin_vectors_{shard}.txt")
    results = os.path.join(build, f"bin_results_{shard}.txt")
    log = os.path.join(build, f"bin_shard_{shard}.log")
    command = [tb, "+test=bin_accuracy", f"+seed={seed}", f"+verilator+seed+{seed}",
               "+verilator+rand+reset+2", f"+vectors={vectors}", f"+results={results}"]
    with open(log, "w") as handle:
        return subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT)


def run_bin(args):
    """Returns 1 when every result is correctly rounded, and prints every miss."""
    start = time.time()
    items = generate_bin(args.bin_seed, args.b2d, args.d2b)
    shards = [[] for _ in range(args.shards)]
    for item in items:
        shards[item[0] % args.shards].append(item)
    for shard, chunk in enumerate(shards):
        with open(os.path.join(args.build, f"bin_vectors_{shard}.txt"), "w") as handle:
            for _, op, fmt_index, rounding, image in chunk:
                handle.write(f"{op:02x} {fmt_index} {rounding} {image:016x}\n")
    runs = [run_bin_shard(args.tb, args.build, shard, args.bin_seed + shard) for shard in range(args.shards)]
    wants = [bin_expected(item) for item in items]
    codes = [run.wait() for run in runs]

    seen = {}
    for shard in range(args.shards):
        path = os.path.join(args.build, f"bin_results_{shard}.txt")
        if os.path.exists(path):
            with open(path) as handle:
                for line in handle:
                    local, image = line.split()
                    seen[shards[shard][int(local)][0]] = int(image, 16)
        with open(os.path.join(args.build, f"bin_shard_{shard}.log")) as handle:
            for line in handle:
                if line.startswith("FAIL") or line.startswith("measure:"):
                    print(f"binary64 shard {shard}: {line.rstrip()}")

    counts = {FROM_B64: [0, 0, 0], TO_B64: [0, 0, 0]}
    for index, op, fmt_index, rounding, image in items:
        cell = counts[op]
        cell[0] += 1
        if index not in seen:
            cell[2] += 1
            continue
        want = wants[index]
        if op == FROM_B64:
            got = decode(FORMATS[fmt_index], seen[index])
            want_text = text_of(want)
            got_text = f"{seen[index]:016x} ({text_of(got)})"
        else:
            got = seen[index]
            want_text = f"{want:016x}"
            got_text = f"{got:016x}"
        if got == want:
            cell[1] += 1
            continue
        cell[2] += 1
        name = "binary64 to decimal64" if op == FROM_B64 else "decimal64 to binary64"
        print(f"not correctly rounded: {name} fmt {fmt_index} {DIRECTION_NAMES[rounding]} argument "
              f"{bin_text(op, fmt_index, image)}, expected {want_text}, result {got_text}")

    ok = not any(codes)
    for op, name in ((FROM_B64, "binary64 to decimal64"), (TO_B64, "decimal64 to binary64")):
        total, correct, wrong = counts[op]
        print(f"measure: accuracy {name}: {total} arguments, {correct} correctly rounded, {wrong} wrong or missing")
        if wrong or total == 0:
            ok = False
    print(f"measure: binary64 accuracy run time {time.time() - start:.1f} s for {len(items)} arguments on "
          f"{args.shards} shards")
    if any(codes):
        print(f"accuracy: binary64 testbench exit codes {codes}")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="folder for vectors, results and logs")
    parser.add_argument("--tb", required=True, help="top-level testbench binary")
    parser.add_argument("--seed", type=int, default=7411)
    parser.add_argument("--d64", type=int, default=200000)
    parser.add_argument("--d128", type=int, default=50000)
    parser.add_argument("--shards", type=int, default=len(os.sched_getaffinity(0)) or os.cpu_count() or 4)
    parser.add_argument("--target", type=float, default=99.9, help="correctly rounded percentage")
    parser.add_argument("--bin-seed", type=int, default=7412)
    parser.add_argument("--b2d", type=int, default=200000, help="binary64 to decimal64 arguments")
    parser.add_argument("--d2b", type=int, default=200000, help="decimal64 to binary64 arguments")
    args = parser.parse_args()

    start = time.time()
    os.makedirs(args.build, exist_ok=True)
    if args.d64 + args.d128 == 0:
        ok = run_bin(args)
        print(f"accuracy: {'pass' if ok else 'FAIL'}")
        return 0 if ok else 1
    items = generate(args.seed, args.d64, args.d128)

    # deal the arguments round robin, so that every shard gets the same mix
    shards = [[] for _ in range(args.shards)]
    for item in items:
        shards[item[0] % args.shards].append(item)
    for shard, chunk in enumerate(shards):
        with open(os.path.join(args.build, f"vectors_{shard}.txt"), "w") as handle:
            for index, op, fmt_index, arg, _ in chunk:
                handle.write(f"{op:02x} {fmt_index} {encode(FORMATS[fmt_index], arg):032x}\n")
    runs = [run_shard(args.tb, args.build, shard, args.seed + shard) for shard in range(args.shards)]

    with multiprocessing.Pool(args.shards) as pool:
        wants = dict((index, (kind, values)) for index, kind, values in
                     pool.imap_unordered(expected, [item[:4] for item in items], chunksize=256))
    model_time = time.time() - start

    codes = [run.wait() for run in runs]
    sim_time = time.time() - start

    seen = {}
    for shard in range(args.shards):
        path = os.path.join(args.build, f"results_{shard}.txt")
        if os.path.exists(path):
            with open(path) as handle:
                for line in handle:
                    local, image = line.split()
                    seen[shards[shard][int(local)][0]] = int(image, 16)
        with open(os.path.join(args.build, f"shard_{shard}.log")) as handle:
            for line in handle:
                if line.startswith("FAIL") or line.startswith("measure:"):
                    print(f"shard {shard}: {line.rstrip()}")

    tally = {}
    misses = 0
    for index, op, fmt_index, arg, region in items:
        fmt = FORMATS[fmt_index]
        kind, values = wants[index]
        cell = tally.setdefault((op, fmt.wide, kind), [0, 0, 0, 0])
        cell[0] += 1
        if index not in seen:
            cell[3] += 1
            continue
        got = decode(fmt, seen[index])
        image = encode(fmt, arg)
        if got == values[0]:
            cell[1] += 1
            continue
        if kind == "rounded" and got in values[1:]:
            cell[2] += 1
            what = "not correctly rounded"
        else:
            cell[3] += 1
            what = "not faithful" if kind == "rounded" else "wrong special result"
        misses += 1
        print(f"{what}: {FUNCTIONS[op]} fmt {fmt_index} {region} argument {image:032x} "
              f"({text_of(arg)}), expected {text_of(values[0])}"
              + (f" (neighbours {text_of(values[1])}, {text_of(values[2])})" if kind == "rounded" else "")
              + f", result {seen[index]:032x} ({text_of(got)})")

    ok = True
    for wide, name in ((False, "decimal64"), (True, "decimal128")):
        total = correct = faithful = wrong = specials = special_wrong = 0
        for op in FUNCTIONS:
            cell = tally.get((op, wide, "rounded"), [0, 0, 0, 0])
            special = tally.get((op, wide, "special"), [0, 0, 0, 0])
            print(f"measure: accuracy {name} {FUNCTIONS[op]}: {cell[0]} arguments, {cell[1]} correctly "
                  f"rounded, {cell[2]} faithful only, {cell[3]} wrong or missing; {special[0]} special, "
                  f"{special[0] - special[1]} of them wrong or missing")
            total += cell[0]
            correct += cell[1]
            faithful += cell[2]
            wrong += cell[3]
            specials += special[0]
            special_wrong += special[0] - special[1]
        share = 100.0 * correct / total if total else 0.0
        print(f"measure: accuracy {name}: {total} rounded results, {share:.4f}% correctly rounded "
              f"(target {args.target}%), {faithful} faithful only, {wrong} not faithful or missing, "
              f"{specials} special arguments with {special_wrong} wrong")
        if wrong or special_wrong or share < args.target or total == 0:
            ok = False
    print(f"measure: accuracy run time {time.time() - start:.1f} s for {len(items)} arguments on "
          f"{args.shards} shards (expected values {model_time:.1f} s, simulation {sim_time:.1f} s)")
    if any(codes):
        print(f"accuracy: testbench exit codes {codes}")
        ok = False
    if args.b2d + args.d2b > 0 and not run_bin(args):
        ok = False
    print(f"accuracy: {'pass' if ok else 'FAIL'}, {misses} elementary results differ from the correctly rounded one")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
