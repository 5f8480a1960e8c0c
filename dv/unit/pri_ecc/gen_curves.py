#!/usr/bin/env python3
# =============================================================================
# gen_curves.py : writes the curve constant table rtl/pri_ecc_curves.sv
# =============================================================================
"""Usage: gen_curves.py OUTPUT.sv

The domain parameters are those of SEC 2 (version 2.0, sections 2.4.2, 2.5.1
and 2.6.1) and RFC 7748 (section 4.1). Each curve is checked here before the
table is written: G on the curve and n G at infinity for the NIST curves.
"""

import sys

CONST_NAMES = ["K_P", "K_N", "K_A", "K_B", "K_GX", "K_GY", "K_C", "K_R2", "K_ONE", "K_R2N",
               "K_ONEN", "K_PM2", "K_NM2"]
ROW_WORDS = 4
MAX_WORDS = 16  # four rows, the range of the row index, so no read passes the end

# -----------------------------------------------------------------------------
# Domain parameters
# -----------------------------------------------------------------------------

P256 = dict(
    name="CURVE_P256",
    p=0xFFFFFFFF00000001000000000000000000000000FFFFFFFFFFFFFFFFFFFFFFFF,
    n=0xFFFFFFFF00000000FFFFFFFFFFFFFFFFBCE6FAADA7179E84F3B9CAC2FC632551,
    b=0x5AC635D8AA3A93E7B3EBBD55769886BC651D06B0CC53B0F63BCE3C3E27D2604B,
    gx=0x6B17D1F2E12C4247F8BCE6E563A440F277037D812DEB33A0F4A13945D898C296,
    gy=0x4FE342E2FE1A7F9B8EE7EB4A7C0F9E162BCE33576B315ECECBB6406837BF51F5,
)

P384 = dict(
    name="CURVE_P384",
    p=int("FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFE"
          "FFFFFFFF0000000000000000FFFFFFFF", 16),
    n=int("FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFC7634D81F4372DDF"
          "581A0DB248B0A77AECEC196ACCC52973", 16),
    b=int("B3312FA7E23EE7E4988E056BE3F82D19181D9C6EFE8141120314088F5013875A"
          "C656398D8A2ED19D2A85C8EDD3EC2AEF", 16),
    gx=int("AA87CA22BE8B05378EB1C71EF320AD746E1D3B628BA79B9859F741E082542A38"
           "5502F25DBF55296C3A545E3872760AB7", 16),
    gy=int("3617DE4A96262C6F5D9E98BF9292DC29F8F41DBD289A147CE9DA3113B5F0B8C0"
           "0A60B1CE1D7E819D7A431D7C90EA0E5F", 16),
)

P521 = dict(
    name="CURVE_P521",
    p=(1 << 521) - 1,
    n=int("01FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFA"
          "51868783BF2F966B7FCC0148F709A5D03BB5C9B8899C47AEBB6FB71E91386409", 16),
    b=int("0051953EB9618E1C9A1F929A21A0B68540EEA2DA725B99B315F3B8B489918EF1"
          "09E156193951EC7E937B1652C0BD3BB1BF073573DF883D2C34F1EF451FD46B503F00", 16),
    gx=int("00C6858E06B70404E9CD9E3ECB662395B4429C648139053FB521F828AF606B4D"
           "3DBAA14B5E77EFE75928FE1DC127A2FFA8DE3348B3C1856A429BF97E7E31C2E5BD66", 16),
    gy=int("011839296A789A3BC0045C8A5FB42C7D1BD998F54449579B446817AFBD17273E"
           "662C97EE72995EF42640C550B9013FAD0761353C7086A272C24088BE94769FD16650", 16),
)

X25519_P = (1 << 255) - 19
X25519_A24 = 121665
X25519_U = 9


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

def point_add(curve, first, second):
    p, a = curve["p"], curve["p"] - 3
    if first is None:
        return second
    if second is None:
        return first
    (x1, y1), (x2, y2) = first, second
    if x1 == x2 and (y1 + y2) % p == 0:
        return None
    if first == second:
        slope = (3 * x1 * x1 + a) * pow(2 * y1, -1, p) % p
    else:
        slope = (y2 - y1) * pow(x2 - x1, -1, p) % p
    x3 = (slope * slope - x1 - x2) % p
    return x3, (slope * (x1 - x3) - y1) % p


def scalar_mult(curve, scalar, point):
    result = None
    for bit in bin(scalar)[2:]:
        result = point_add(curve, result, result)
        if bit == "1":
            result = point_add(curve, result, point)
    return result


def check(curve):
    p, b, gx, gy = curve["p"], curve["b"], curve["gx"], curve["gy"]
    if (gy * gy - (gx ** 3 - 3 * gx + b)) % p != 0:
        sys.exit(f"{curve['name']}: G is not on the curve")
    if scalar_mult(curve, curve["n"], (gx, gy)) is not None:
        sys.exit(f"{curve['name']}: n G is not at infinity")


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------

def words_of(bits):
    return max(3, (bits + 63) // 64)


def weierstrass_row(curve):
    p = curve["p"]
    words = words_of(p.bit_length())
    r = 1 << (64 * words)
    n = curve["n"]
    t = n.bit_length()
    c = -((-(1 << (t + 65))) // n)
    values = [p, n, (p - 3) * r % p, curve["b"] * r % p, curve["gx"] * r % p,
              curve["gy"] * r % p, c, r * r % p, r % p, r * r % n, r % n, p - 2, n - 2]
    return dict(name=curve["name"], words=words, a_minus3=1, weierstrass=1,
                ladder_top=t + 64, values=values)


def x25519_row():
    p = X25519_P
    words = words_of(p.bit_length())
    r = 1 << (64 * words)
    values = [p, 0, X25519_A24 * r % p, 0, X25519_U * r % p, 0, 0, r * r % p, r % p, 0, 0,
              p - 2, 0]
    return dict(name="CURVE_X25519", words=words, a_minus3=0, weierstrass=0, ladder_top=254,
                values=values)


def hex_literal(bits, value):
    digits = (bits + 3) // 4
    text = f"{value:0{digits}x}"
    groups = [text[max(0, end - 16):end] for end in range(len(text), 0, -16)]
    return f"{bits}'h" + "_".join(reversed(groups))


def emit(rows, out):
    const_bits = MAX_WORDS * 64
    w = out.write
    w("// =============================================================================\n")
    w("// pri_ecc_curves.sv : curve constant table (generated)\n")
    w("// =============================================================================\n\n")
    w("// Generated by dv/unit/pri_ecc/gen_curves.py from the SEC 2 and RFC 7748\n")
    w("// domain parameters. Edit the generator, not this file.\n\n")
    w("module pri_ecc_curves\n")
    w("  import pri_pkg::*;\n")
    w("  import pri_ecc_pkg::*;\n")
    w("(\n")
    w("    input  curve_e                     info_curve_i,\n")
    w("    output curve_info_t                info_o,\n")
    w("    input  curve_e                     row_curve_i,\n")
    w("    output curve_info_t                row_info_o,\n")
    w("    input  const_e                     row_const_i,\n")
    w("    input  logic        [    RowW-1:0] row_index_i,\n")
    w("    output word_t       [NumBanks-1:0] row_o\n")
    w(");\n\n")
    w(f"  localparam int unsigned ConstBits = {const_bits};\n")
    w("  localparam int unsigned RowBits = NumBanks * WordW;\n\n")
    w("  typedef logic [ConstBits-1:0] constant_t;\n\n")

    w("  // ===========================================================================\n")
    w("  // Curve parameters\n")
    w("  // ===========================================================================\n\n")
    w("  function automatic curve_info_t info(curve_e curve);\n")
    w("    curve_info_t result;\n")
    w("    result = '0;\n")
    w("    unique case (curve)\n")
    for row in rows:
        w(f"      {row['name']}: begin\n")
        w("        result.known       = 1'b1;\n")
        w(f"        result.weierstrass = 1'b{row['weierstrass']};\n")
        w(f"        result.a_minus3    = 1'b{row['a_minus3']};\n")
        w(f"        result.words       = word_count_t'({row['words']});\n")
        w(f"        result.ladder_top  = bit_index_t'({row['ladder_top']});\n")
        w("      end\n")
    w("      default: result = '0;\n")
    w("    endcase\n")
    w("    return result;\n")
    w("  endfunction\n\n")

    w("  // ===========================================================================\n")
    w("  // Window constants\n")
    w("  // ===========================================================================\n\n")
    for row in rows:
        w(f"  function automatic constant_t {row['name'].lower()}(const_e index);\n")
        w("    constant_t result;\n")
        w("    unique case (index)\n")
        for name, value in zip(CONST_NAMES, row["values"]):
            w(f"      {name}:\n")
            w(f"      result = {hex_literal(const_bits, value)};\n")
        w("      default: result = '0;\n")
        w("    endcase\n")
        w("    return result;\n")
        w("  endfunction\n\n")
    w("  function automatic constant_t constant(curve_e curve, const_e index);\n")
    w("    constant_t result;\n")
    w("    unique case (curve)\n")
    width = max(len(row["name"]) for row in rows) + 1
    for row in rows:
        label = f"{row['name']}:".ljust(width)
        w(f"      {label} result = {row['name'].lower()}(index);\n")
    w(f"      {'default:'.ljust(width)} result = '0;\n")
    w("    endcase\n")
    w("    return result;\n")
    w("  endfunction\n\n")

    w("  constant_t row_constant;\n\n")
    w("  assign info_o       = info(info_curve_i);\n")
    w("  assign row_info_o   = info(row_curve_i);\n")
    w("  assign row_constant = constant(row_curve_i, row_const_i);\n")
    w("  assign row_o        = row_constant[row_index_i*RowBits+:RowBits];\n\n")
    w("endmodule\n")


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    for curve in (P256, P384, P521):
        check(curve)
    rows = [weierstrass_row(P256), weierstrass_row(P384), weierstrass_row(P521),
            x25519_row()]
    with open(sys.argv[1], "w", encoding="ascii") as out:
        emit(rows, out)


if __name__ == "__main__":
    main()
