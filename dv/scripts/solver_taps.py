#!/usr/bin/env python3
import argparse
import sys

import numpy as np

SAMPLE_RATE = 7.2e9
HALF = 96             # taps either side of the centre
ATTENUATION = 60.0    # dB, Kaiser design target of G
STOP_EDGE = 3.2e9     # G is a stopband below this
TAP_SHIFT = 16        # G has a gain of 2^16 at Nyquist
TWIDDLE_SHIFT = 14
SIGNAL_EDGE = 3.2e9
NOISE_PASS = 3.0e9
DIGIT_TARGET = -56.0  # dB, worst H below 3.2 GHz for the signed-digit G
DIGIT_LEAKAGE = -78.0  # dB, noise-weighted leakage of the signed-digit G
DIGIT_SCALE = 0.8     # gain of the signed-digit G against 2^16, moves the digit count by a few %
DIFF_SHIFT = 15

# Taps 1 to 16 of the statistics' own differentiator at 2^-15, least squares
# on the relative error to 3.25 GHz. The model keeps the same table.
STAT_DIFF_TAP = (32473, -15801, 10064, -7076, 5203, -3903, 2946, -2215,
                 1648, -1204, 859, -591, 389, -239, 130, -42)


# G is a Kaiser low-pass modulated to Nyquist by (-1)^i, H = G * G
def ideal(half, attenuation):
    beta = 0.1102 * (attenuation - 8.7)
    width = (attenuation - 7.95) / (2.285 * 2 * np.pi * 2 * half) * SAMPLE_RATE
    stop = SAMPLE_RATE / 2 - STOP_EDGE
    cutoff = (stop - width / 2) / SAMPLE_RATE
    i = np.arange(-half, half + 1)
    low = 2 * cutoff * np.sinc(2 * cutoff * i) * np.kaiser(2 * half + 1, beta)
    low /= low.sum()
    return low * (-1.0) ** i * 2**TAP_SHIFT


def design(half, attenuation):
    return np.round(ideal(half, attenuation)).astype(np.int64)


# SIGNED-DIGIT ROUNDING

def digits(value):
    """Nonzero digits of the canonic signed-digit form of an integer."""
    value = abs(int(value))
    count = 0
    while value:
        if value & 1:
            count += 1
            value += 1 if value & 2 else -1
        value >>= 1
    return count


# Nearest value with at most count digits to every tap
def naive(taps, count):
    limit = 1 << 15
    values = np.arange(-limit, limit + 1)
    allowed = values[np.array([digits(v) for v in values]) <= count]
    index = np.clip(np.searchsorted(allowed, taps), 1, len(allowed) - 1)
    below = allowed[index - 1]
    above = allowed[index]
    return np.where(np.abs(taps - below) <= np.abs(above - taps), below, above)


def noise_taper(freqs):
    return np.clip((SIGNAL_EDGE - freqs) / (SIGNAL_EDGE - NOISE_PASS), 0.0, 1.0)


# The rounding starts from the nearest integers and takes one digit off one
# tap at a time. Each step takes the tap, and the neighbour below or above
# with one digit fewer, that leaves the lowest worst stopband and leakage
# against their targets, and it stops when no step keeps both under them.
# Naive rounding to a fixed digit count a tap (see --report) costs far more
# stopband for the digits saved. The leakage target keeps the leaked signal small against the
# converter noise in u, which the stopband target alone does not.
def signed_digit(half, attenuation, target, leakage, scale):
    exact = ideal(half, attenuation)[half:] * scale
    limit = 1 << 15
    values = np.arange(-limit, limit + 1)
    weight = np.array([digits(v) for v in values])
    by_digits = [values[weight <= count] for count in range(weight.max() + 1)]
    freqs = np.linspace(0.0, SIGNAL_EDGE, 3201)
    basis = np.cos(2 * np.pi * np.outer(freqs / SAMPLE_RATE, np.arange(half + 1)))
    basis[:, 1:] *= 2
    bound = 10 ** (target / 20) * scale * 2**TAP_SHIFT
    taper = noise_taper(freqs) / noise_taper(freqs).sum()
    leak_bound = 10 ** (leakage / 10) * (scale * 2**TAP_SHIFT) ** 2
    taps = np.round(exact)
    response = basis @ taps
    while True:
        best = None
        for side in (0, 1):
            candidate = taps.copy()
            usable = np.zeros(half + 1, dtype=bool)
            for t in range(half + 1):
                count = digits(taps[t])
                if count == 0:
                    continue
                allowed = by_digits[count - 1]
                k = np.searchsorted(allowed, exact[t]) - 1 + side
                candidate[t] = allowed[min(max(k, 0), len(allowed) - 1)]
                usable[t] = True
            moved = response[:, None] + basis * (candidate - taps)[None, :]
            worst = np.maximum(np.abs(moved).max(axis=0) / bound,
                               np.sqrt(taper @ (moved * moved) / leak_bound))
            worst[~usable] = np.inf
            t = int(np.argmin(worst))
            if best is None or worst[t] < best[0]:
                best = (worst[t], t, candidate[t])
        if best[0] > 1.0:
            break
        _, t, value = best
        response += basis[:, t] * (value - taps[t])
        taps[t] = value
    taps = taps.astype(np.int64)
    return np.concatenate([taps[:0:-1], taps])


def power_gain(taps, freqs):
    half = (len(taps) - 1) // 2
    i = np.arange(-half, half + 1)
    g = np.cos(2 * np.pi * np.outer(freqs / SAMPLE_RATE, i)) @ (taps / 2.0**TAP_SHIFT)
    return g * g


def db(value):
    return 10 * np.log10(np.maximum(value, 1e-30))


def report(taps, scale=1.0):
    half = (len(taps) - 1) // 2
    print("G: %d taps, sum of |g| %d, largest %d, shift %d, gain %.3f of 2^%d" %
          (len(taps), np.abs(taps).sum(), np.abs(taps).max(), TAP_SHIFT, scale, TAP_SHIFT))
    total = sum(digits(v) for v in taps)
    print("signed digits: %d in all, %.2f a tap, %d adders an instant for the lane parts of u" %
          (total, total / len(taps), total - 16))
    taps = taps / scale
    print("H = G * G: %d taps; H(f) = G(f)^2 is the power gain of G" % (4 * half + 1))
    for ghz in (0.5, 1.0, 2.0, 2.8, 3.0, 3.1, 3.15, 3.2, 3.25, 3.3, 3.35, 3.4, 3.5, 3.6):
        print("  %.2f GHz  H %7.1f dB" % (ghz, db(power_gain(taps, np.array([ghz * 1e9])))[0]))
    band = np.linspace(0.0, SIGNAL_EDGE, 64001)
    worst = db(power_gain(taps, band)).max()
    print("worst H over 0 to %.1f GHz: %.1f dB (budget -55 dB)" % (SIGNAL_EDGE / 1e9, worst))
    # Leakage of the test noise (flat to 3.0 GHz, taper to 3.2 GHz) against its own power
    taper = noise_taper(band)
    leak = np.sum(power_gain(taps, band) * taper) / np.sum(taper)
    print("noise-weighted leakage: %.1f dB" % db(leak))
    # No stage is decimated before the products, so nothing aliases
    print("aliasing: none, every output is a full-rate convolution")
    guard = np.linspace(SIGNAL_EDGE, SAMPLE_RATE / 2, 4001)
    gain = power_gain(taps, guard)
    print("guard band: -3 dB from %.3f GHz, -1 dB from %.3f GHz" %
          (guard[np.argmax(gain > 0.5)] / 1e9, guard[np.argmax(gain > 10**-0.1)] / 1e9))
    print("per evaluated instant: %d multiplies for the lane parts of u, %d for v, 32 for B and C" %
          (len(taps), len(taps)))
    return worst


def twiddles():
    k = np.arange(16)
    return (np.round(np.cos(2 * np.pi * k / 16) * 2**TWIDDLE_SHIFT).astype(int),
            np.round(np.sin(2 * np.pi * k / 16) * 2**TWIDDLE_SHIFT).astype(int))


def table(name, taps):
    lines = [f"constexpr std::array<int64_t, {len(taps)}> {name} = {{"]
    for start in range(0, len(taps), 8):
        lines.append("    " + ", ".join(str(v) for v in taps[start:start + 8]) + ",")
    return lines + ["};"]


def header(taps, signed, scale):
    half = (len(taps) - 1) // 2
    cos, sin = twiddles()
    lines = [
        "// Generated by dv/scripts/solver_taps.py; do not edit.",
        "#pragma once",
        "",
        "#include <array>",
        "#include <cstdint>",
        "",
        "namespace bdl {",
        "",
        f"constexpr int kSolverHalf = {half};",
        f"constexpr int kSolverTapShift = {TAP_SHIFT};",
        f"constexpr int kTwiddleShift = {TWIDDLE_SHIFT};",
        "",
        "// G taps from -kSolverHalf to +kSolverHalf",
    ]
    lines += table("kSolverTap", taps)
    lines += [
        "",
        f"// Same G rounded to few signed digits a tap, gain {scale} of the above",
    ]
    lines += table("kSolverTapSignedDigit", signed)
    lines += [
        "",
        "// cos and sin of 2 pi k / 16",
        "constexpr std::array<int64_t, 16> kTwiddleCos = {" + ", ".join(map(str, cos)) + "};",
        "constexpr std::array<int64_t, 16> kTwiddleSin = {" + ", ".join(map(str, sin)) + "};",
        "",
        "}  // namespace bdl",
        "",
    ]
    return "\n".join(lines)


def sv_table(name, width_name, bounds, values):
    width = max(abs(v) for v in values).bit_length() + 1
    lines = [f"  localparam logic signed [{width_name}-1:0] {name}[{bounds}] = '{{"]
    for i, v in enumerate(values):
        sep = "," if i + 1 < len(values) else ""
        sign = "-" if v < 0 else ""
        lines.append(f"      {sign}{width}'sd{abs(v)}{sep}")
    return lines + ["  };"]


def package(taps):
    half = (len(taps) - 1) // 2
    width = max(abs(int(v)) for v in taps).bit_length() + 1
    diff_width = max(abs(v) for v in STAT_DIFF_TAP).bit_length() + 1
    lines = [
        "// Solver filter taps, generated by dv/scripts/solver_taps.py; do not edit.",
        "package bdl_solver_taps_pkg;",
        "",
        "  // RESIDUAL FILTER G",
        f"  localparam int SOL_G_HALF = {half};",
        f"  localparam int SOL_G_COEF_W = {width};",
        f"  localparam int SOL_G_SHIFT = {TAP_SHIFT};",
        "  // tap t at index t + SOL_G_HALF",
    ]
    lines += sv_table("SOL_G_TAP", "SOL_G_COEF_W", "0:2*SOL_G_HALF", [int(v) for v in taps])
    lines += [
        "",
        "  // STATISTICS DIFFERENTIATOR",
        f"  localparam int SOL_DIFF_HALF = {len(STAT_DIFF_TAP)};",
        f"  localparam int SOL_DIFF_COEF_W = {diff_width};",
        f"  localparam int SOL_DIFF_SHIFT = {DIFF_SHIFT};",
    ]
    lines += sv_table("SOL_DIFF_TAP", "SOL_DIFF_COEF_W", "1:SOL_DIFF_HALF", list(STAT_DIFF_TAP))
    lines += ["", "endpackage", ""]
    return "\n".join(lines)


# COST OF THE STATISTICS

MULTIPLIER_CELLS = 600.0  # 16x16 on ASAP7, scaled by the product of the operand widths
ADDER_CELLS_PER_BIT = 2.5  # 40 cells for a 16-bit adder
Y_BITS = 16
D_BITS = 18
U_BITS = 16  # total u into the products, assumed, the model does not limit it
MOMENT_MULTIPLIES = 16  # a beat at two instants a beat, from the moment engine
U_SHIFT = 12


def bits(bound):
    return int(np.ceil(np.log2(bound + 1))) + 1


def multiplier(width_a, width_b):
    return MULTIPLIER_CELLS * width_a * width_b / 256.0


# One lane part is a sum over one residue class of the taps. A signed-digit
# tap with n digits costs n terms, and a lane part of t terms costs t - 1
# adders, as wide as the full sum or, with the terms rounded, as the lane
# part and its guard bits. With multipliers, each tap is one multiply and the
# lane part costs one adder fewer than its taps.
def cost(taps, instants, drop, lane_drop, signed, guard):
    tap_bits = bits(np.abs(taps).max())
    lane_sum = max(np.abs(taps[r::16]).sum() for r in range(16))
    cells = 0.0
    adders = 0
    multiplies = 0
    widths = []
    for operand in (Y_BITS, D_BITS):
        width = operand - drop
        full = bits(lane_sum * 2.0 ** (width - 1))
        part = full - (U_SHIFT - drop)
        widths.append(part - lane_drop)
        if signed:
            count = instants * (sum(digits(v) for v in taps) - 16)
        else:
            count = instants * (len(taps) - 16)
            multiplies += instants * len(taps)
            cells += instants * len(taps) * multiplier(width, tap_bits)
        adders += count
        cells += count * (part + guard if guard >= 0 else full) * ADDER_CELLS_PER_BIT
        cells += 16 * instants * multiplier(U_BITS, part - lane_drop)
    multiplies += 32 * instants + MOMENT_MULTIPLIES * instants // 2
    cells += MOMENT_MULTIPLIES * instants / 2 * MULTIPLIER_CELLS
    return adders, multiplies, widths, cells


def cost_report(taps, signed, budget_only):
    print("cells: %.0f a 16x16 multiplier scaled by operand widths, %.1f an adder bit; "
          "u into the products %d bits" % (MULTIPLIER_CELLS, ADDER_CELLS_PER_BIT, U_BITS))
    print("%-50s %4s %7s %6s %4s %4s %7s" %
          ("option", "inst", "adders", "mults", "u_k", "v_k", "kcells"))
    # Name, taps, instants a beat, operand bits dropped, lane-part bits
    # dropped, signed digits, guard bits of rounded terms
    options = [
        ("reference, multipliers", taps, 2, 0, 0, False, -1),
        ("reference taps in signed digits", taps, 2, 0, 0, True, -1),
        ("signed-digit rounding, stopband only", budget_only, 2, 0, 0, True, -1),
        ("signed-digit rounding", signed, 2, 0, 0, True, -1),
        ("signed-digit rounding, operands 2, lanes 8", signed, 2, 2, 8, True, -1),
        ("reference taps, operands 2, lanes 8", taps, 2, 2, 8, True, -1),
        ("reference taps, operands 3, lanes 8", taps, 2, 3, 8, True, -1),
        ("reference taps, operands 4, lanes 8", taps, 2, 4, 8, True, -1),
        ("reference taps, operands 2, lanes 8, guard 2", taps, 2, 2, 8, True, 2),
        ("reference taps, operands 2, lanes 8, guard 4", taps, 2, 2, 8, True, 4),
        ("one instant a beat, multipliers", taps, 1, 0, 0, False, -1),
        ("one instant a beat, reference taps in signed digits", taps, 1, 0, 0, True, -1),
        ("one instant a beat, operands 2, lanes 8, guard 4", taps, 1, 2, 8, True, 4),
    ]
    for name, values, instants, drop, lane_drop, use_digits, guard in options:
        adders, multiplies, widths, cells = cost(values, instants, drop, lane_drop, use_digits, guard)
        print("%-50s %4d %7d %6d %4d %4d %7.0f" %
              (name, instants, adders, multiplies, widths[0], widths[1], cells / 1000))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/model/model_solver_taps.h")
    parser.add_argument("--package", default="rtl/bdl_solver_taps_pkg.sv")
    parser.add_argument("--report", action="store_true")
    parser.add_argument("--cost", action="store_true")
    parser.add_argument("--half", type=int, default=HALF)
    parser.add_argument("--attenuation", type=float, default=ATTENUATION)
    parser.add_argument("--digit-target", type=float, default=DIGIT_TARGET)
    parser.add_argument("--digit-leakage", type=float, default=DIGIT_LEAKAGE)
    parser.add_argument("--digit-scale", type=float, default=DIGIT_SCALE)
    args = parser.parse_args()
    taps = design(args.half, args.attenuation)
    signed = signed_digit(args.half, args.attenuation, args.digit_target, args.digit_leakage,
                          args.digit_scale)
    if args.cost:
        budget_only = signed_digit(args.half, args.attenuation, args.digit_target, 0.0,
                                   args.digit_scale)
        cost_report(taps, signed, budget_only)
        return 0
    if args.report:
        report(taps)
        print()
        print("signed-digit G")
        report(signed, args.digit_scale)
        band = np.linspace(0.0, SIGNAL_EDGE, 64001)
        taper = noise_taper(band)
        for count in (2, 3, 4):
            rounded = naive(taps, count)
            gain = power_gain(rounded, band)
            print("naive rounding to %d digits a tap: %d digits, worst H below %.1f GHz %.1f dB, "
                  "leakage %.1f dB" % (count, sum(digits(v) for v in rounded), SIGNAL_EDGE / 1e9,
                                       db(gain).max(), db(np.sum(gain * taper) / np.sum(taper))))
        return 0
    with open(args.out, "w") as handle:
        handle.write(header(taps, signed, args.digit_scale))
    with open(args.package, "w") as handle:
        handle.write(package(taps))
    return 0


if __name__ == "__main__":
    sys.exit(main())
