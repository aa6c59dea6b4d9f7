#!/usr/bin/env python3
import argparse
import ast
import operator
import re
import shutil
import subprocess
from decimal import (Context, Decimal, ROUND_CEILING, ROUND_FLOOR, ROUND_HALF_EVEN, ROUND_HALF_UP,
                     getcontext)
from pathlib import Path

# Every intermediate is kept at 160 digits, the thread context included, because a product
# rounded to the default 28 digits would corrupt the late table entries.
CTX = Context(prec=160)
getcontext().prec = 160

RTL = Path(__file__).resolve().parent
PACKAGES = (RTL / "vdf_elem_pkg.sv", RTL / "vdf_elem_types_pkg.sv")

OPERATORS = {ast.Add: operator.add, ast.Sub: operator.sub, ast.Mult: operator.mul,
             ast.FloorDiv: operator.floordiv, ast.USub: operator.neg}


# integer expression of a localparam, over the parameters read before it
def evaluate(text, known):
    def value(node):
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name) and node.id in known:
            return known[node.id]
        if isinstance(node, ast.BinOp) and type(node.op) in OPERATORS:
            return OPERATORS[type(node.op)](value(node.left), value(node.right))
        if isinstance(node, ast.UnaryOp) and type(node.op) in OPERATORS:
            return OPERATORS[type(node.op)](value(node.operand))
        raise SystemExit(f"gen_vdf_elem_pkg: cannot evaluate {text!r}")
    return value(ast.parse(text.strip().replace("/", "//"), mode="eval").body)


# The integer parameters, the BCD constants as numbers and the integer arrays of the
# hand-written packages.
def read_packages(paths):
    known = {}
    for path in paths:
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", path.read_text(), flags=re.S)
        for name, expression in re.findall(r"localparam\s+int\s+(\w+)\s*=\s*([^;']+);", text):
            known[name] = evaluate(expression, known)
        for name, digits in re.findall(r"localparam\s+\w+\s+(\w+)\s*=\s*\d+'h([0-9]+);", text):
            known[name] = int(digits)
        for name, items in re.findall(r"localparam\s+int\s+(\w+)\s*\[\d+\]\s*=\s*'\{([^}]*)\}",
                                      text):
            known[name] = [evaluate(item, known) for item in items.split(",")]
    return known


PACKAGE = read_packages(PACKAGES)

# widths in BCD digits
W_DIGITS = PACKAGE["ELEM_R_W_DIGITS"]
E_DIGITS = PACKAGE["ELEM_R_E_DIGITS"]
FRAC = PACKAGE["ELEM_R_FRAC"]
T_FRAC = PACKAGE["ELEM_R_T_FRAC"]
T_DIGITS = T_FRAC + 2
A_FRAC = PACKAGE["ELEM_R_A_FRAC"]
B_DIGITS = PACKAGE["ELEM_B_DIGITS"]
SNAP_DIGITS = PACKAGE["ELEM_R_SNAP_DIGITS"]

# iteration counts: last antilog digit index, and log digits after the start index
ITER_D64 = PACKAGE["ELEM_R_ITER_D64"]
ITER_D128 = PACKAGE["ELEM_R_ITER_D128"]
DIGIT_MAX = PACKAGE["ELEM_R_DIGIT_MAX"]
SERIES_FIRST = PACKAGE["ELEM_R_SERIES_FIRST"]
ITER_LOG_D64 = PACKAGE["ELEM_R_ITER_LOG_D64"]
ITER_LOG_D128 = PACKAGE["ELEM_R_ITER_LOG_D128"]
# last log table row in decimal128 and in decimal64, three series terms beyond
J_TABLE = PACKAGE["ELEM_R_J_TABLE"]
J_TABLE_D64 = PACKAGE["ELEM_R_J_TABLE_D64"]
SLOW_LAST = PACKAGE["ELEM_R_SLOW_LAST"]
NEAR_ADJ = PACKAGE["ELEM_R_NEAR_ADJ"]

FIRST_LOW = -25
FIRST_HIGH = 9
FIRST_E_FRAC = PACKAGE["ELEM_R_FIRST_E_FRAC"]
FIRST_E_DIGITS = PACKAGE["ELEM_R_FIRST_E_DIGITS"]
# W[1] read from its four leading positions lies at most this far below W[1]
FIRST_EST_ERROR = Decimal("0.0112")
LOG_INDEX_LOW = 10
LOG_INDEX_HIGH = 99
LOG_ONE_INDEX = (10, 95, 96, 97, 98, 99)

# both first-factor tables are addressed by two leading BCD digits
LEAD_DIGITS = PACKAGE["ELEM_R_LEAD_DIGITS"]
# step index of the sequencer, the shorter index of the antilogarithm rows, the signed digit of
# either recurrence (-9 to 9) and the number of a shared log first factor
INDEX_W = PACKAGE["ELEM_R_INDEX_W"]
ROW_INDEX_W = PACKAGE["ELEM_R_ROW_INDEX_W"]
DIGIT_W = PACKAGE["ELEM_R_DIGIT_W"]
FACTOR_W = PACKAGE["ELEM_R_FACTOR_W"]

LN10 = CTX.ln(Decimal(10))


def fixed(value, frac, digits, rounding):
    scaled = CTX.multiply(value, Decimal(10) ** frac).to_integral_value(rounding=rounding)
    return int(scaled) % 10 ** digits


def floor_digits(value, frac):
    return int(CTX.multiply(value, Decimal(10) ** frac).to_integral_value(rounding=ROUND_FLOOR))


def log10(value):
    return CTX.divide(CTX.ln(value), LN10)


# pass constants: ln 10 in digits 1..34 (times 10^-33) and 35..68 (times 10^-67)
LN10_HI = floor_digits(LN10, 33)
LN10_LO = floor_digits(LN10, 67) - LN10_HI * 10 ** 34

# exp exponent estimate: six leading digits of x times 1/ln 10 truncated to six digits, with a
# bias of 0.06 for a negative x, so that k is never one too large in magnitude for x > 0 and never
# one too small for x < 0
K_RECIPROCAL = floor_digits(CTX.divide(1, LN10), 6)
K_X_DIGITS = PACKAGE["ELEM_R_K_X_DIGITS"]
K_BIAS = PACKAGE["ELEM_R_K_BIAS"]
K_MULTIPLE_DIGITS = PACKAGE["ELEM_R_K_MULTIPLE_DIGITS"]
assert 9 * K_RECIPROCAL < 10 ** K_MULTIPLE_DIGITS

W_NEG_TEN_LN10 = fixed(-10 * LN10, FRAC, W_DIGITS, ROUND_HALF_EVEN)


# exp first factor by the integer part i of the estimate of W[1] = 10 m, read from four positions,
# so that m lies in [i/10, (i + 1 + FIRST_EST_ERROR)/10): E[2] = f with four fraction digits near
# exp(i/10 + 0.05), and 100 ln f in W format. W[2] = 100 (m - ln f) then lies in [-5.388, 5.5),
# which the repeated step at j = 2 reduces by a digit of -5 to 5 without leaving its estimate range.
def first_entries():
    entries = {}
    for i in range(FIRST_LOW, FIRST_HIGH + 1):
        centre = Decimal(i) / 10 + Decimal("0.05")
        factor = CTX.exp(centre).quantize(Decimal(10) ** -FIRST_E_FRAC, rounding=ROUND_HALF_EVEN)
        log = CTX.ln(factor)
        low = Decimal(i) / 10
        high = low + (1 + FIRST_EST_ERROR) / 10
        assert 100 * (low - log) >= Decimal("-5.388") and 100 * (high - log) <= Decimal("5.5")
        entries[i] = (int(factor * 10 ** FIRST_E_FRAC), fixed(100 * log, FRAC, W_DIGITS,
                                                               ROUND_HALF_EVEN))
    return entries


FIRST = first_entries()

# exp W term 10^(j+1) ln(1 + e 10^-j) = 10 e - c, where the fraction c is kept in a row register.
# From SERIES_FIRST on, c is the exact quadratic term e^2 10^(1-j) / 2, and each later row is the
# one before shifted right by a digit. Step 2 only takes digits -1 to 1. Row 1 serves the repeated
# step at j = 2, which does not scale W, so it holds c/10 of that step for the digits -5 to 5.
def row_term(j, e):
    if j == 1:
        value = e - 100 * CTX.ln(1 + Decimal(e) / 100)
    elif j == SERIES_FIRST:
        value = Decimal(e * e) / 2 * Decimal(10) ** (1 - j)
    else:
        value = 10 * e - Decimal(10) ** (j + 1) * CTX.ln(1 + Decimal(e) / Decimal(10) ** j)
    assert 0 <= value < 1
    return fixed(value, FRAC, FRAC, ROUND_HALF_EVEN)


# the row of step j: the table up to SERIES_FIRST, and the series term shifted down beyond it
def row_value(j, e):
    return ROW[(min(j, SERIES_FIRST), e)] // 10 ** max(0, j - SERIES_FIRST)


ROW = {(j, e): row_term(j, e)
       for j in range(1, SERIES_FIRST + 1) for e in range(-DIGIT_MAX, DIGIT_MAX + 1)
       if e and (j != 2 or abs(e) == 1)}


# log terms 10^j log(1 + e 10^-j) and the three series terms beyond J_TABLE, T format
def log_of(kind, value):
    return log10(value) if kind else CTX.ln(value)


# The digit reaches -9 to 9 only at j = 2. W[2] stays below 10, so |W[3]| < 5.47 and every later
# digit lies in -5 to 5, and the tables hold only those.
def log_digits(j):
    return range(-9, 10) if j == 2 else range(-DIGIT_MAX, DIGIT_MAX + 1)


TBL = {(kind, j, e): fixed(Decimal(10) ** j * log_of(kind, 1 + Decimal(e) / Decimal(10) ** j),
                           T_FRAC, T_DIGITS, ROUND_HALF_UP)
       for kind in (0, 1) for j in range(2, J_TABLE + 1) for e in log_digits(j)}
LIN = {(kind, e): fixed(CTX.divide(Decimal(e), LN10) if kind else Decimal(e), T_FRAC, T_DIGITS,
                        ROUND_HALF_UP)
       for kind in (0, 1) for e in log_digits(3)}
QUAD = {(kind, e): fixed(CTX.divide(Decimal(e * e) / 2, LN10) if kind else Decimal(e * e) / 2,
                         T_FRAC, T_DIGITS, ROUND_HALF_UP)
        for kind in (0, 1) for e in log_digits(3)}
CUBE = {(kind, e): fixed(CTX.divide(Decimal(e ** 3) / 3, LN10 if kind else 1), T_FRAC, T_DIGITS,
                         ROUND_HALF_UP)
        for kind in (0, 1) for e in log_digits(3)}


# log first factor by the leading digits d1 d2 of m0 = 0.d1 d2 ..., where m = m0 for d1 >= 5
# and m = 10 m0 otherwise. The factors are shared among neighbouring intervals: going up in m, each
# new factor is the smallest three-digit c1 that keeps W[2] = 100 (m c1 - 1) above -5.2 at the
# bottom of the first interval not yet covered, and it serves every interval up to the last where
# W[2] stays at 10 or below.
def log_interval(index):
    low = Decimal(index) / 100 if index >= 50 else Decimal(index) / 10
    return low, low + (Decimal("0.01") if index >= 50 else Decimal("0.1"))


def log_factors():
    order = sorted((index for index in range(LOG_INDEX_LOW, LOG_INDEX_HIGH + 1)
                    if index not in LOG_ONE_INDEX), key=lambda index: log_interval(index)[0])
    factors = {index: Decimal(1) for index in LOG_ONE_INDEX}
    c1 = None
    for index in order:
        low, high = log_interval(index)
        if c1 is None or not (100 * (low * c1 - 1) > Decimal("-5.2") and
                              100 * (high * c1 - 1) <= 10):
            c1 = (Decimal("0.948") / low).quantize(Decimal("0.001"), rounding=ROUND_CEILING)
            c1 = Context(prec=3, rounding=ROUND_CEILING).plus(c1)
        assert -5.2 < 100 * (low * c1 - 1) and 100 * (high * c1 - 1) <= 10, index
        factors[index] = c1
    return factors


LOG_C1 = log_factors()
LOG_FACTORS = sorted(set(LOG_C1.values()))
LOG_FACTOR_NUMBER = {index: LOG_FACTORS.index(c1) for index, c1 in LOG_C1.items()}
assert len(LOG_FACTORS) <= 2 ** FACTOR_W
LOG_C1_OPERAND = {index: int(c1 * Decimal(10) ** 16) for index, c1 in LOG_C1.items()}
LOG_FIRST = {(kind, index): fixed(log_of(kind, c1), T_FRAC, T_DIGITS, ROUND_HALF_UP)
             for kind in (0, 1) for index, c1 in LOG_C1.items()}


# j = 2 log selection e = -round(W / (1 + W/100)): the W where the rounding changes, 10^-4 units
def log2_thresholds():
    result = []
    for h in range(-9, 9):
        t = Decimal(h) + Decimal("0.5")
        result.append(int((t / (1 - t / 100) * 10000).to_integral_value()))
    return result


THR_LOG2 = log2_thresholds()


def bcd(value, digits):
    return "%d'h%0*d" % (4 * digits, digits, value)


# two leading digits as a table key
def lead_label(index):
    return bcd(index % 10 ** LEAD_DIGITS, LEAD_DIGITS)


HEADER = "// Generated by rtl/gen_vdf_elem_pkg.py, do not edit."


# The constants that the recurrence derives from ln 10 and the log thresholds are written by hand
# in vdf_elem_pkg, and they must equal the values computed here.
def check_package():
    expected = {"ELEM_LN10_HI": LN10_HI, "ELEM_LN10_LO": LN10_LO,
                "ELEM_R_W_NEG_TEN_LN10": W_NEG_TEN_LN10, "ELEM_R_THR_LOG2": THR_LOG2}
    wrong = [name for name, value in expected.items() if PACKAGE.get(name) != value]
    if wrong:
        raise SystemExit("gen_vdf_elem_pkg: vdf_elem_pkg.sv disagrees with the computed "
                         + ", ".join(f"{name} = {expected[name]}" for name in wrong))


# bits of each port type that can take part in a table key
KEY_WIDTHS = {"logic": 1, "logic [3:0]": 4, "logic signed [3:0]": 4,
              "elem_r_lead_t": 4 * LEAD_DIGITS, "elem_r_index_t": INDEX_W,
              "elem_r_row_index_t": ROW_INDEX_W, "elem_r_digit_t": DIGIT_W}


# the header and port list of a table module, with ports as (direction, type, name)
def render_header(name, ports, packages=("vdf_elem_pkg",)):
    lines = [HEADER, f"module {name}"]
    lines += [f"  import {package}::*;" for package in packages]
    lines.append("(")
    for number, (direction, kind, port) in enumerate(ports):
        end = "," if number < len(ports) - 1 else ""
        lines.append(f"    {direction} {kind} {port}{end}")
    lines.append(");")
    return lines


# One constant table as a module of its own: for each output a function of the key with one case
# arm per entry, each a list of (label, value) with a default. The arms end in return, as the tables
# of the other units do.
def render_module(name, ports, cases, key=("i_index",)):
    lines = render_header(name, ports)
    w = lines.append
    types = {port: kind for _, kind, port in ports}
    arguments = ", ".join(f"{types[port]} {port[2:]}" for port in key)
    names = ", ".join(port[2:] for port in key)
    select = names if len(key) == 1 else "key"
    key_width = sum(KEY_WIDTHS[types[port]] for port in key)
    for output, entries, default in cases:
        function = output[2:].replace("[", "_").replace("]", "")
        kind = types.get(output, "elem_r_row_t")
        w("")
        w(f"  function automatic {kind} {function}({arguments});")
        if len(key) > 1:
            w(f"    logic [{key_width - 1}:0] key;")
            w(f"    key = {{{names}}};")
        w(f"    case ({select})")
        for label, value in entries:
            w(f"      {label}: return {value};")
        w(f"      default: return {default};")
        w("    endcase")
        w("  endfunction")
    w("")
    for output, _, _ in cases:
        function = output[2:].replace("[", "_").replace("]", "")
        w(f"  assign {output} = {function}({', '.join(key)});")
    w("")
    w("endmodule")
    return "\n".join(lines) + "\n"


# The first factor of the logarithm in two steps: the interval index selects the number of a
# shared factor, and the number selects the factor or its logarithm.
def render_factor_module(name, outputs, functions, extra_inputs=(), packages=("vdf_elem_pkg",)):
    ports = [*extra_inputs, ("input", "elem_r_lead_t", "i_index"), *outputs]
    lines = render_header(name, ports, packages)
    w = lines.append
    w("")
    w("  function automatic elem_r_factor_t factor_number(elem_r_lead_t index);")
    w("    case (index)")
    for index, number in sorted(LOG_FACTOR_NUMBER.items()):
        w(f"      {lead_label(index)}: return {FACTOR_W}'d{number};")
    w("      default: return '0;")
    w("    endcase")
    w("  endfunction")
    for _, function, kind, entries in functions:
        w("")
        w(f"  function automatic {kind} {function}(elem_r_factor_t number);")
        w("    case (number)")
        for label, value in entries:
            w(f"      {label}: return {value};")
        w("      default: return '0;")
        w("    endcase")
        w("  endfunction")
    w("")
    w("  elem_r_factor_t number;")
    for output, _, kind, _ in functions:
        if not output.startswith("o_"):
            w(f"  {kind} {output};")
    w("")
    w("  assign number = factor_number(i_index);")
    for output, function, _, _ in functions:
        w(f"  assign {output} = {function}(number);")
    w("")
    w("endmodule")
    return "\n".join(lines) + "\n"


def row_digit(row):
    return row - DIGIT_MAX if row < DIGIT_MAX else row - DIGIT_MAX + 1


def render_tables():
    modules = {}
    first = sorted(FIRST.items())
    modules["vdf_elem_first_rom"] = render_module(
        "vdf_elem_first_rom",
        [("input", "elem_r_lead_t", "i_index"), ("output", "elem_r_first_e_t", "o_e"),
         ("output", "elem_r_w_t", "o_term")],
        [("o_e", [(lead_label(i), bcd(factor, FIRST_E_DIGITS)) for i, (factor, _) in first],
          bcd(10 ** FIRST_E_FRAC, FIRST_E_DIGITS)),
         ("o_term", [(lead_label(i), bcd(term, W_DIGITS)) for i, (_, term) in first], "'0")])

    rows = [("{%d'd%d, 4'h%x}" % (ROW_INDEX_W, j, e % 16), bcd(row_value(j, e), FRAC))
            for j in range(1, ITER_D128 + 1) for e in range(-DIGIT_MAX, DIGIT_MAX + 1)
            if (min(j, SERIES_FIRST), e) in ROW]
    text = render_module(
        "vdf_elem_row_rom",
        [("input", "elem_r_row_index_t", "i_index"), ("input", "logic signed [3:0]", "i_digit"),
         ("output", "elem_r_row_t", "o_row")],
        [("o_row", rows, "'0")], key=("i_index", "i_digit"))
    body = text.split("  assign o_row")[0]
    body = body.replace("    input logic signed [3:0] i_digit,\n", "")
    body = body.replace("output elem_r_row_t o_row", "output elem_r_rows_t o_rows")
    for row in range(2 * DIGIT_MAX):
        body += f"  assign o_rows[{row}] = row(i_index, 4'sd{abs(row_digit(row))});\n".replace(
            "4'sd", "-4'sd" if row_digit(row) < 0 else "4'sd")
    modules["vdf_elem_row_rom"] = body + "\nendmodule\n"

    modules["vdf_elem_log_rom"] = render_module(
        "vdf_elem_log_rom",
        [("input", "logic", "i_log10"), ("input", "elem_r_index_t", "i_index"),
         ("input", "elem_r_digit_t", "i_digit"), ("output", "elem_r_t_t", "o_term")],
        [("o_term", [("{1'b%d, %d'd%d, %d'h%02x}" % (kind, INDEX_W, j, DIGIT_W, e % 2 ** DIGIT_W),
                      bcd(term, T_DIGITS))
                     for (kind, j, e), term in sorted(TBL.items())], "'0")],
        key=("i_log10", "i_index", "i_digit"))

    series = []
    for output, table in (("o_linear", LIN), ("o_quadratic", QUAD), ("o_cubic", CUBE)):
        series.append((output, [("{1'b%d, %d'h%02x}" % (kind, DIGIT_W, e % 2 ** DIGIT_W),
                                 bcd(term, T_DIGITS))
                                for (kind, e), term in sorted(table.items())], "'0"))
    modules["vdf_elem_series_rom"] = render_module(
        "vdf_elem_series_rom",
        [("input", "logic", "i_log10"), ("input", "elem_r_digit_t", "i_digit"),
         ("output", "elem_r_t_t", "o_linear"), ("output", "elem_r_t_t", "o_quadratic"),
         ("output", "elem_r_t_t", "o_cubic")], series, key=("i_log10", "i_digit"))

    modules["vdf_elem_c1_rom"] = render_factor_module(
        "vdf_elem_c1_rom", [("output", "mul_b_t", "o_c1")],
        [("o_c1", "c1", "mul_b_t", [(f"{FACTOR_W}'d{number}", bcd(int(c1 * 10 ** 16), 17))
                                    for number, c1 in enumerate(LOG_FACTORS)])],
        packages=("vdf_pkg", "vdf_elem_pkg"))

    first = []
    for kind in (0, 1):
        terms = [(f"{FACTOR_W}'d{number}",
                  bcd(fixed(log_of(kind, c1), T_FRAC, T_DIGITS, ROUND_HALF_UP), T_DIGITS))
                 for number, c1 in enumerate(LOG_FACTORS)]
        name = "log10" if kind else "ln"
        first.append((f"term_{name}", f"{name}_term", "elem_r_t_t", terms))
    text = render_factor_module(
        "vdf_elem_log_first_rom", [("output", "elem_r_t_t", "o_term")],
        [(output, function, kind, terms) for output, function, kind, terms in first],
        extra_inputs=[("input", "logic", "i_log10")])
    modules["vdf_elem_log_first_rom"] = text.replace(
        "  assign term_ln = ln_term(number);\n  assign term_log10 = log10_term(number);\n",
        "  assign o_term = i_log10 ? log10_term(number) : ln_term(number);\n").replace(
        "  elem_r_t_t term_ln;\n  elem_r_t_t term_log10;\n", "")

    modules["vdf_elem_k_rom"] = render_module(
        "vdf_elem_k_rom",
        [("input", "logic [3:0]", "i_digit"), ("output", "elem_r_k_multiple_t", "o_multiple")],
        [("o_multiple",
          [("4'd%d" % d, bcd(d * K_RECIPROCAL, K_MULTIPLE_DIGITS)) for d in range(10)], "'0")],
        key=("i_digit",))
    return modules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default=str(RTL), help="folder of the table modules")
    args = parser.parse_args()
    check_package()

    # the files are formatted as the rest of the RTL, and make lint compares them byte for byte
    formatter = shutil.which("verible-verilog-format")
    if not formatter:
        raise SystemExit("gen_vdf_elem_pkg: verible-verilog-format not found")

    folder = Path(args.rtl)
    paths = []
    for name, text in render_tables().items():
        paths.append(folder / f"{name}.sv")
        paths[-1].write_text(text)
    subprocess.run([formatter, "--inplace", *map(str, paths)], check=True)


if __name__ == "__main__":
    main()
