#!/usr/bin/env python3
import argparse
import random

MAX_DIGITS = 70
MODULUS = 9
BCD, CODE_4221 = 0, 1


def digit_weight(code, digit):
    if code == CODE_4221:
        return 4 * (digit >> 3 & 1) + 2 * (digit >> 2 & 1) + 2 * (digit >> 1 & 1) + (digit & 1)
    return digit


def residue(code, digits):
    return sum(digit_weight(code, digit) for digit in digits) % MODULUS


# digit 0 is the least significant and sits in bits 3:0
def tree_line(code, digits):
    field = 0
    for position, digit in enumerate(digits):
        field |= digit << (4 * position)
    return f"T {code} {len(digits)} {field:0{MAX_DIGITS}x} {residue(code, digits)}"


def tree_vectors(rng, random_count):
    lines = []
    for code in (BCD, CODE_4221):
        largest = 9 if code == BCD else 15
        for count in range(1, MAX_DIGITS + 1):
            lines.append(tree_line(code, [0] * count))
            lines.append(tree_line(code, [9] * count))
            lines.append(tree_line(code, [15] * count))
            if code == CODE_4221:
                # the codes of 8 and 7
                lines.append(tree_line(code, [0b1011] * count))
                lines.append(tree_line(code, [0b1110] * count))

            # one nonzero digit at each position, every single bit and a random value
            for position in range(count):
                for value in (1, 2, 4, 8, rng.randrange(1, 16)):
                    digits = [0] * count
                    digits[position] = value
                    lines.append(tree_line(code, digits))

            for _ in range(random_count):
                style = rng.randrange(4)
                if style == 0:
                    digits = [rng.randrange(largest + 1) for _ in range(count)]
                elif style == 1:
                    digits = [rng.randrange(16) for _ in range(count)]
                elif style == 2:
                    digits = [rng.choice((0, 9, 15)) for _ in range(count)]
                else:
                    digits = [rng.randrange(16) if rng.random() < 0.2 else 0 for _ in range(count)]
                lines.append(tree_line(code, digits))
    return lines


def function_vectors():
    lines = []
    for a in range(MODULUS):
        for b in range(MODULUS):
            lines.append(f"F add {a} {b} {(a + b) % MODULUS}")
            lines.append(f"F sub {a} {b} {(a - b) % MODULUS}")
            lines.append(f"F mul {a} {b} {a * b % MODULUS}")
        lines.append(f"F neg {a} 0 {-a % MODULUS}")
    for value in range(2 * MODULUS):
        lines.append(f"F fold {value} 0 {value % MODULUS}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=24, help="random vectors per length and code")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    trees = tree_vectors(rng, args.random)
    functions = function_vectors()
    with open(args.out, "w") as out:
        for line in functions + trees:
            out.write(line + "\n")
    print(f"gen_residue_vectors: {len(trees)} tree vectors, {len(functions)} function vectors")


if __name__ == "__main__":
    main()
