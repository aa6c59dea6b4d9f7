#!/usr/bin/env python3
import argparse
from decimal import Context, Decimal, ROUND_FLOOR, ROUND_HALF_EVEN, ROUND_HALF_UP, getcontext
from pathlib import Path

# Every intermediate is kept at 160 digits, the thread context included, because a product
# rounded to the default 28 digits would corrupt the late table entries.
CTX = Context(prec=160)
getcontext().prec = 160

# widths in BCD digits
W_DIGITS = 46
E_DIGITS = 45
FRAC = 44
T_FRAC = 44
T_DIGITS = T_FRAC + 2
A_FRAC = 47
B_DIGITS = A_FRAC + 5
SNAP_DIGITS = 4

# iteration counts: last antilog digit index, and log digits after the start index
ITER_D64 = 21
ITER_D128 = 39
DIGIT_MAX = 5
SERIES_FIRST = 14
ITER_LOG_D64 = 24
ITER_LOG_D128 = 42
# last log table row in decimal128 and in decimal64, three series terms beyond
J_TABLE = 14
J_TABLE_D64 = 8
SLOW_LAST = 4
NEAR_ADJ = -21

FIRST_LOW = -250
FIRST_HIGH = 105
LOG_INDEX_LOW = 10
LOG_INDEX_HIGH = 99
LOG_ONE_INDEX = (10, 95, 96, 97, 98, 99)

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
K_X_DIGITS = 6
K_BIAS = 6

W_NEG_TEN_LN10 = fixed(-10 * LN10, FRAC, W_DIGITS, ROUND_HALF_EVEN)


# exp first digit by the signed estimate v of W[1] = 10 m in tenths: E[2] = exp(m) at the centre
# of the estimate interval, with three fraction digits, and 100 ln E[2] in W format
def first_entries():
    entries = {}
    for v in range(FIRST_LOW, FIRST_HIGH + 1):
        centre = (Decimal(v) / 10 + Decimal("0.0555")) / 10
        e2 = CTX.exp(centre).quantize(Decimal("0.001"), rounding=ROUND_HALF_EVEN)
        entries[v] = (int(e2 * 1000), fixed(100 * CTX.ln(e2), FRAC, W_DIGITS, ROUND_HALF_EVEN))
    return entries


FIRST = first_entries()

# exp W term 10^(j+1) ln(1 + e 10^-j) = 10 e - c, where the fraction c is kept in a row register.
# From SERIES_FIRST on, c is the exact quadratic term e^2 10^(1-j) / 2, and each later row is the
# one before shifted right by a digit. Step 2 only takes digits -1 to 1.
def row_term(j, e):
    if j == SERIES_FIRST:
        value = Decimal(e * e) / 2 * Decimal(10) ** (1 - j)
    else:
        value = 10 * e - Decimal(10) ** (j + 1) * CTX.ln(1 + Decimal(e) / Decimal(10) ** j)
    assert 0 <= value < 1
    return fixed(value, FRAC, FRAC, ROUND_HALF_EVEN)


ROW = {(j, e): row_term(j, e)
       for j in range(2, SERIES_FIRST + 1) for e in range(-DIGIT_MAX, DIGIT_MAX + 1)
       if e and (j > 2 or abs(e) == 1)}


# log terms 10^j log(1 + e 10^-j) and the three series terms beyond J_TABLE, T format
def log_of(kind, value):
    return log10(value) if kind else CTX.ln(value)


TBL = {(kind, j, e): fixed(Decimal(10) ** j * log_of(kind, 1 + Decimal(e) / Decimal(10) ** j),
                           T_FRAC, T_DIGITS, ROUND_HALF_UP)
       for kind in (0, 1) for j in range(2, J_TABLE + 1) for e in range(-9, 10)}
LIN = {(kind, e): fixed(CTX.divide(Decimal(e), LN10) if kind else Decimal(e), T_FRAC, T_DIGITS,
                        ROUND_HALF_UP)
       for kind in (0, 1) for e in range(-9, 10)}
QUAD = {(kind, e): fixed(CTX.divide(Decimal(e * e) / 2, LN10) if kind else Decimal(e * e) / 2,
                         T_FRAC, T_DIGITS, ROUND_HALF_UP)
        for kind in (0, 1) for e in range(-9, 10)}
CUBE = {(kind, e): fixed(CTX.divide(Decimal(e ** 3) / 3, LN10 if kind else 1), T_FRAC, T_DIGITS,
                         ROUND_HALF_UP)
        for kind in (0, 1) for e in range(-9, 10)}


# log first factor by the leading digits d1 d2 of m0 = 0.d1 d2 ..., where m = m0 for d1 >= 5
# and m = 10 m0 otherwise: three significant digits of the reciprocal of the interval centre
def log_factors():
    factors = {}
    for index in range(LOG_INDEX_LOW, LOG_INDEX_HIGH + 1):
        low = Decimal(index) / 100 if index >= 50 else Decimal(index) / 10
        high = low + (Decimal("0.01") if index >= 50 else Decimal("0.1"))
        if index in LOG_ONE_INDEX:
            c1 = Decimal(1)
        else:
            c1 = Context(prec=3).plus(1 / ((low + high) / 2))
        assert -5.2 < 100 * (low * c1 - 1) and 100 * (high * c1 - 1) < 10.5
        factors[index] = c1
    return factors


LOG_C1 = log_factors()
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


def render():
    lines = []
    w = lines.append
    w("// Generated by rtl/gen_vdf_elem_pkg.py, do not edit.")
    w("package vdf_elem_pkg;")
    w("")
    w("  /* verilator lint_off UNUSEDPARAM */")
    w("")
    w("  // widths in BCD digits")
    w(f"  localparam int ELEM_R_W_DIGITS = {W_DIGITS};")
    w(f"  localparam int ELEM_R_E_DIGITS = {E_DIGITS};")
    w(f"  localparam int ELEM_R_FRAC = {FRAC};")
    w(f"  localparam int ELEM_R_T_FRAC = {T_FRAC};")
    w(f"  localparam int ELEM_R_A_FRAC = {A_FRAC};")
    w(f"  localparam int ELEM_R_SNAP_DIGITS = {SNAP_DIGITS};")
    w("")
    w("  // iteration counts and table extent")
    w(f"  localparam int ELEM_R_ITER_D64 = {ITER_D64};")
    w(f"  localparam int ELEM_R_ITER_D128 = {ITER_D128};")
    w(f"  localparam int ELEM_R_DIGIT_MAX = {DIGIT_MAX};")
    w(f"  localparam int ELEM_R_SERIES_FIRST = {SERIES_FIRST};")
    w(f"  localparam int ELEM_R_ITER_LOG_D64 = {ITER_LOG_D64};")
    w(f"  localparam int ELEM_R_ITER_LOG_D128 = {ITER_LOG_D128};")
    w(f"  localparam int ELEM_R_J_TABLE = {J_TABLE};")
    w(f"  localparam int ELEM_R_J_TABLE_D64 = {J_TABLE_D64};")
    w(f"  localparam int ELEM_R_SLOW_LAST = {SLOW_LAST};")
    w(f"  localparam int ELEM_R_NEAR_ADJ = {NEAR_ADJ};")
    w("")
    w(f"  typedef logic [{4 * W_DIGITS - 1}:0] elem_r_w_t;")
    w(f"  typedef logic [{4 * E_DIGITS - 1}:0] elem_r_e_t;")
    w(f"  typedef logic [{4 * FRAC - 1}:0] elem_r_row_t;")
    w(f"  typedef logic [{4 * T_DIGITS - 1}:0] elem_r_t_t;")
    w("")
    w("  // pass constants")
    w(f"  localparam logic [135:0] ELEM_LN10_HI = {bcd(LN10_HI, 34)};")
    w(f"  localparam logic [135:0] ELEM_LN10_LO = {bcd(LN10_LO, 34)};")
    w(f"  localparam int ELEM_R_K_X_DIGITS = {K_X_DIGITS};")
    w(f"  localparam int ELEM_R_K_BIAS = {K_BIAS};")
    w(f"  localparam elem_r_w_t ELEM_R_W_NEG_TEN_LN10 = {bcd(W_NEG_TEN_LN10, W_DIGITS)};")
    w("")

    w("  // multiples of the six-digit 1/ln 10 for the exponent estimate")
    w("  function automatic logic [27:0] elem_r_k_multiple(logic [3:0] d);")
    w("    case (d)")
    for d in range(10):
        w("      4'd%d: return 28'h%07d;" % (d, d * K_RECIPROCAL))
    w("      default: return '0;")
    w("    endcase")
    w("  endfunction")
    w("")
    w("  // exp first digit: E[2] with three fraction digits, and 100 ln E[2]")
    w("  function automatic logic [15:0] elem_r_first_e(logic [11:0] index);")
    w("    case (index)")
    for v, (e2, _) in sorted(FIRST.items()):
        w("      12'h%03d: return 16'h%04d;" % (v % 1000, e2))
    w("      default: return 16'h1000;")
    w("    endcase")
    w("  endfunction")
    w("")
    w("  function automatic elem_r_w_t elem_r_first_term(logic [11:0] index);")
    w("    case (index)")
    for v, (_, term) in sorted(FIRST.items()):
        w("      12'h%03d: return %s;" % (v % 1000, bcd(term, W_DIGITS)))
    w("      default: return '0;")
    w("    endcase")
    w("  endfunction")
    w("")

    w("  // exp row fractions c = 10 e - 10^(j+1) ln(1 + e 10^-j), the series term at the last j")
    w("  function automatic elem_r_row_t elem_r_row(logic [3:0] j, logic signed [3:0] e);")
    w("    logic [7:0] key;")
    w("    key = {j, e};")
    w("    case (key)")
    for (j, e), term in sorted(ROW.items()):
        w("      {4'd%d, 4'h%x} : return %s;" % (j, e % 16, bcd(term, FRAC)))
    w("      default: return '0;")
    w("    endcase")
    w("  endfunction")
    w("")

    w("  // log terms 10^j ln(1 + e 10^-j) and 10^j log10(1 + e 10^-j)")
    w("  function automatic elem_r_t_t elem_r_tbl(logic log10, logic [6:0] j, logic signed [4:0] e);")
    w("    logic [12:0] key;")
    w("    key = {log10, j, e};")
    w("    case (key)")
    for (kind, j, e), term in sorted(TBL.items()):
        w("      {1'b%d, 7'd%d, 5'h%02x} : return %s;" % (kind, j, e % 32, bcd(term, T_DIGITS)))
    w("      default: return '0;")
    w("    endcase")
    w("  endfunction")
    w("")
    for name, table in (("lin", LIN), ("quad", QUAD), ("cube", CUBE)):
        w(f"  function automatic elem_r_t_t elem_r_{name}(logic log10, logic signed [4:0] e);")
        w("    logic [5:0] key;")
        w("    key = {log10, e};")
        w("    case (key)")
        for (kind, e), term in sorted(table.items()):
            w("      {1'b%d, 5'h%02x} : return %s;" % (kind, e % 32, bcd(term, T_DIGITS)))
        w("      default: return '0;")
        w("    endcase")
        w("  endfunction")
        w("")

    w("  // log first factor c1 as a pass operand c1 10^16, and its logarithm")
    w("  function automatic logic [67:0] elem_r_log_c1(logic [7:0] index);")
    w("    case (index)")
    for index, operand in sorted(LOG_C1_OPERAND.items()):
        w("      8'h%02d:   return 68'h%017d;" % (index, operand))
    w("      default: return '0;")
    w("    endcase")
    w("  endfunction")
    w("")
    w("  function automatic elem_r_t_t elem_r_log_first(logic log10, logic [7:0] index);")
    w("    logic [8:0] key;")
    w("    key = {log10, index};")
    w("    case (key)")
    for (kind, index), term in sorted(LOG_FIRST.items()):
        w("      {1'b%d, 8'h%02d} : return %s;" % (kind, index, bcd(term, T_DIGITS)))
    w("      default: return '0;")
    w("    endcase")
    w("  endfunction")
    w("")

    w("  // j = 2 log digit thresholds on 10 West + 5, in units of 10^-4")
    w("  localparam int ELEM_R_THR_LOG2[18] = '{")
    w(",\n".join(f"      {t}" for t in THR_LOG2))
    w("  };")
    w("")
    w("  /* verilator lint_on UNUSEDPARAM */")
    w("")
    w("endpackage")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(Path(__file__).with_name("vdf_elem_pkg.sv")))
    args = parser.parse_args()
    Path(args.out).write_text(render())


if __name__ == "__main__":
    main()
