#!/usr/bin/env python3
import argparse
import pathlib

import galois

GF_M = 14
FIELD_ORDER = (1 << GF_M) - 1
BCH_T = 40
CODE_K = 15823
PARITY_BITS = GF_M * BCH_T
DATA_BITS = 8192
CW_BITS = DATA_BITS + PARITY_BITS
BEAT_BITS = 64
CW_BEATS = (CW_BITS + BEAT_BITS - 1) // BEAT_BITS

# The last beat carries 48 bits. The syndrome and Chien stages treat it as a
# full beat whose low 16 coefficients are zero, which multiplies the received
# polynomial by x^16.
PAD_BITS = CW_BEATS * BEAT_BITS - CW_BITS
FIRST_BEAT_BASE = CW_BITS - BEAT_BITS  # exponent of offset 0 in beat 0


class Field:
    def __init__(self, poly):
        self.poly = poly
        self.exp = []
        value = 1
        for _ in range(FIELD_ORDER):
            self.exp.append(value)
            value <<= 1
            if value >> GF_M:
                value ^= poly

    def power(self, k):
        return self.exp[k % FIELD_ORDER]

    def const_mul_masks(self, k):
        """Masks of x -> x * alpha^k, one 14-bit mask per output bit."""
        return [
            sum(((self.power(k + i) >> bit) & 1) << i for i in range(GF_M))
            for bit in range(GF_M)
        ]

    def linear_masks(self, column_exponents):
        """Masks of the map whose input bit i adds alpha^column_exponents[i]."""
        return [
            sum(((self.power(e) >> bit) & 1) << i for i, e in enumerate(column_exponents))
            for bit in range(GF_M)
        ]


def check_code(gf):
    alpha = gf.primitive_element
    if int(alpha) != 2:
        raise SystemExit(f"primitive element is {int(alpha)}, expected x")

    code = galois.BCH(FIELD_ORDER, CODE_K, extension_field=gf)
    if code.t != BCH_T or code.generator_poly.degree != PARITY_BITS:
        raise SystemExit(f"BCH({FIELD_ORDER}, {CODE_K}) has t = {code.t}")

    product = galois.Poly([1], field=galois.GF2)
    for i in range(1, 2 * BCH_T, 2):
        product *= (alpha**i).minimal_poly()
    if product != code.generator_poly:
        raise SystemExit("generator polynomial differs from the minimal polynomial product")
    return code.generator_poly


def odd_part(k):
    shift = 0
    while k % 2 == 0:
        k //= 2
        shift += 1
    return k, shift


def build_tables(field, generator):
    # Every table is a set of GF(2) masks: an output bit is the parity of
    # the input ANDed with its mask.
    tables = {}

    # syndromes: offset o of a beat is the coefficient of x^o in that beat
    tables["SYN_IN_MASK"] = [
        [
            sum(((field.power(i * o) >> bit) & 1) << o for o in range(BEAT_BITS))
            for bit in range(GF_M)
        ]
        for i in range(1, 2 * BCH_T, 2)
    ]
    tables["SYN_STEP_MASK"] = [
        field.const_mul_masks(BEAT_BITS * i) for i in range(1, 2 * BCH_T, 2)
    ]

    # S_k = (S'_i * alpha^(-16 i))^(2^s) for k = i * 2^s, i odd
    sources = []
    out_masks = []
    for k in range(1, 2 * BCH_T):
        i, shift = odd_part(k)
        sources.append((i - 1) // 2)
        out_masks.append(field.linear_masks([(b - PAD_BITS * i) << shift for b in range(GF_M)]))
    tables["SYN_OUT_SOURCE"] = sources
    tables["SYN_OUT_MASK"] = out_masks

    # Chien search: beat c tests exponents FIRST_BEAT_BASE - 64 c + o
    tables["CHIEN_INIT_MASK"] = [
        field.const_mul_masks(-FIRST_BEAT_BASE * j) for j in range(1, BCH_T + 1)
    ]
    tables["CHIEN_STEP_MASK"] = [
        field.const_mul_masks(BEAT_BITS * j) for j in range(1, BCH_T + 1)
    ]
    tables["CHIEN_EVAL_MASK"] = [
        [
            sum(
                ((field.power(b - j * o) >> bit) & 1) << (GF_M * (j - 1) + b)
                for j in range(1, BCH_T + 1)
                for b in range(GF_M)
            )
            for bit in range(GF_M)
        ]
        for o in range(BEAT_BITS)
    ]

    # encoder: x^(560 + o) mod g(x) for every offset o of the beat
    gen_int = int("".join(str(int(c)) for c in generator.coeffs), 2)
    remainders = []
    value = 1 << (PARITY_BITS - 1)
    for o in range(BEAT_BITS):
        value <<= 1
        if value >> PARITY_BITS:
            value ^= gen_int
        remainders.append(value)
    tables["ENC_MASK"] = [
        sum(((remainders[o] >> k) & 1) << o for o in range(BEAT_BITS)) for k in range(PARITY_BITS)
    ]
    return tables


def hex_literal(width, value):
    return f"{width}'h{value:0{(width + 3) // 4}x}"


def array_2d(name, width, rows, row_name, column_name):
    lines = [f"  localparam logic [{width - 1}:0] {name}[{row_name}][{column_name}] = '{{"]
    for index, row in enumerate(rows):
        separator = "," if index + 1 < len(rows) else ""
        lines.append("      '{")
        for column, value in enumerate(row):
            tail = "," if column + 1 < len(row) else ""
            lines.append(f"          {hex_literal(width, value)}{tail}")
        lines.append(f"      }}{separator}")
    lines.append("  };")
    return lines


def array_1d(name, width, values, size_name):
    lines = [f"  localparam logic [{width - 1}:0] {name}[{size_name}] = '{{"]
    for index, value in enumerate(values):
        tail = "," if index + 1 < len(values) else ""
        lines.append(f"      {hex_literal(width, value)}{tail}")
    lines.append("  };")
    return lines


def render(field, tables):
    lines = [
        "// Generated by dv/bch/gen_bch_tables.py from galois, do not edit.",
        "package sm_bch_tables_pkg;",
        "",
        "  // CODE",
        f"  localparam int GF_M = {GF_M};",
        f"  localparam logic [GF_M:0] GF_POLY = {hex_literal(GF_M + 1, field.poly)};"
        "  // primitive, alpha = x",
        f"  localparam int BCH_T = {BCH_T};",
        "  localparam int PARITY_BITS = GF_M * BCH_T;",
        f"  localparam int NUM_SYNDROMES = 2 * BCH_T - 1;  // S_1 to S_79",
        f"  localparam int BEAT_BITS = {BEAT_BITS};",
        f"  localparam int CW_BEATS = {CW_BEATS};",
        f"  localparam int DATA_BEATS = {DATA_BITS // BEAT_BITS};",
        f"  localparam int PAD_BITS = {PAD_BITS};  // absent low offsets of the last beat",
        "",
        "  // SYNDROMES",
    ]
    lines += array_2d("SYN_IN_MASK", BEAT_BITS, tables["SYN_IN_MASK"], "BCH_T", "GF_M")
    lines += array_2d("SYN_STEP_MASK", GF_M, tables["SYN_STEP_MASK"], "BCH_T", "GF_M")
    lines.append("  localparam int SYN_OUT_SOURCE[NUM_SYNDROMES] = '{")
    sources = tables["SYN_OUT_SOURCE"]
    for index, source in enumerate(sources):
        tail = "," if index + 1 < len(sources) else ""
        lines.append(f"      {source}{tail}")
    lines.append("  };")
    lines += array_2d("SYN_OUT_MASK", GF_M, tables["SYN_OUT_MASK"], "NUM_SYNDROMES", "GF_M")
    lines += ["", "  // CHIEN SEARCH"]
    lines += array_2d("CHIEN_INIT_MASK", GF_M, tables["CHIEN_INIT_MASK"], "BCH_T", "GF_M")
    lines += array_2d("CHIEN_STEP_MASK", GF_M, tables["CHIEN_STEP_MASK"], "BCH_T", "GF_M")
    lines += array_2d(
        "CHIEN_EVAL_MASK", PARITY_BITS, tables["CHIEN_EVAL_MASK"], "BEAT_BITS", "GF_M"
    )
    lines += ["", "  // ENCODER"]
    lines += array_1d("ENC_MASK", BEAT_BITS, tables["ENC_MASK"], "PARITY_BITS")
    lines += ["", "endpackage", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(
        description="Write the constant tables of the BCH unit from the galois field and code.")
    default_out = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "sm_bch_tables_pkg.sv"
    parser.add_argument("--out", type=pathlib.Path, default=default_out)
    args = parser.parse_args()

    gf = galois.GF(2**GF_M)
    generator = check_code(gf)
    field = Field(int(gf.irreducible_poly))
    args.out.write_text(render(field, build_tables(field, generator)))
    print(f"field polynomial {gf.irreducible_poly}, wrote {args.out}")


if __name__ == "__main__":
    main()
