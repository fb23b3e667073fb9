#!/usr/bin/env python3
import argparse
import os
import sys

# One BLAS thread, so that the script keeps to one core
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

SAMPLE_RATE = 7.2e9
LANES = 16
CYCLES = 1 << 21
SIGNAL_RMS = 350.0  # LSB, as in the residual-skew runs
THERMAL_RMS = 0.3  # LSB
SIGNAL_EDGE = 3.2e9
GRID = 1 << 18
FS = 1e-15


# INPUT SPECTRUM
# The testbench noise filter: Kaiser-windowed sinc, 255 taps, pass to 3.0 GHz
# and stop from 3.2 GHz, scaled to the rms level


def noise_taps():
    half = 127
    cutoff = 0.5 * (3.0e9 + 3.2e9) / SAMPLE_RATE
    x = np.arange(-half, half + 1)
    taps = 2.0 * cutoff * np.sinc(2.0 * cutoff * x) * np.i0(10.06 * np.sqrt(1.0 - (x / (half + 1))**2))
    return taps * SIGNAL_RMS / np.sqrt(np.sum(taps**2))


# Bin frequencies wrapped to +-fs/2, signal density and the white floor, all
# per sample so that the density integrates to the variance over one fs
def spectra(count, cutoff_hz):
    freq = np.fft.fftfreq(count) * SAMPLE_RATE
    signal = np.abs(np.fft.fft(noise_taps(), count))**2
    if cutoff_hz > 0.0:
        signal = signal / (1.0 + (freq / cutoff_hz)**2)
    floor = THERMAL_RMS**2 + 1.0 / 12.0
    return freq, signal, floor


# PATTERN DERIVATIVES
# Input bin l reaches output bin k = l + d blocks of fs/16 through
# E_kl = G_d + j w_l T_d. Pattern m has real unknowns (re G, im G, re T, im T),
# or (G, T) for m = 8, and G_(16-m) = conj(G_m).


def differences(m):
    return [m] if m == LANES // 2 else [m, LANES - m]


def derivative(m, d, w):
    one = np.ones_like(w)
    if m == LANES // 2:
        return np.array([one + 0j, 1j * w])
    sign = 1.0 if d == m else -1.0
    return np.array([one + 0j, sign * 1j * one, 1j * w, -sign * w + 0j])


# Value at the bin d blocks of fs/16 above, for every bin
def shifted(values, d):
    return np.roll(values, -d * (values.shape[-1] // LANES), axis=-1)


# Expected Fisher matrix of one pattern for a record of `samples` samples.
# "gaussian" treats the whole output as a cyclostationary Gaussian process and
# keeps the bin pairs with both ends below `edge`. "regression" treats the
# input as known and keeps the pairs whose output bin lies between `edge` and
# Nyquist.
def fisher(m, grid, samples, kind, edge):
    freq, signal, floor = grid
    w = 2.0 * np.pi * freq
    total = floor + signal
    inband = np.abs(freq) < edge
    guard = np.abs(freq) >= edge
    size = 2 if m == LANES // 2 else 4
    matrix = np.zeros((size, size))
    for d in differences(m):
        # output bin k = l + d, input bin l
        k_signal, k_total, k_w = shifted(signal, d), shifted(total, d), shifted(w, d)
        forward = derivative(m, d, w)
        if kind == "gaussian":
            backward = derivative(m, (LANES - d) % LANES, k_w)
            change = forward * signal + k_signal * np.conj(backward)
            weight = (inband & shifted(inband, d)) / (total * k_total)
            matrix += np.real((change * weight) @ np.conj(change).T)
        else:
            weight = 2.0 * signal * (np.abs(freq) < SIGNAL_EDGE) * shifted(guard, d) / k_total
            matrix += np.real((forward * weight) @ np.conj(forward).T)

    # Both halves of the spectrum were summed, and a real record holds half
    # as many independent bins
    return matrix * samples / len(freq) / 2.0


# Covariance of the skew unknowns with the gain unknowns as nuisance, the
# same with gain known, and the ratio of the two informations
def skew_bound(matrix):
    half = len(matrix) // 2
    gain, cross, skew = matrix[:half, :half], matrix[:half, half:], matrix[half:, half:]
    schur = skew - cross.T @ np.linalg.solve(gain, cross)
    return np.linalg.inv(schur), np.linalg.inv(skew), np.trace(schur) / np.trace(skew)


# Per-lane rms of one pattern's skew error, from its unknowns' variances
def lane_share(m, covariance):
    scale = 1.0 if m == LANES // 2 else 2.0
    return np.sqrt(scale * np.trace(covariance))


def dof_rms(covariance):
    return np.sqrt(np.trace(covariance) / len(covariance))


# BOUND TABLES


def tables(cutoff_hz):
    samples = CYCLES * LANES
    grid = spectra(GRID, cutoff_hz)
    freq, signal, floor = grid
    print("input %.0f LSB rms to 3.2 GHz, thermal %.2f LSB rms, 12-bit quantization, "
          "%d cycles (%d samples)" % (SIGNAL_RMS, THERMAL_RMS, CYCLES, samples))
    print("input density against the converter floor (dB):" +
          "".join(" %.2f GHz %.0f," % (f / 1e9, 10 * np.log10(np.interp(f, freq[:GRID // 2], signal[:GRID // 2]) / floor))
                  for f in (1.0e9, 3.0e9, 3.1e9, 3.15e9, 3.2e9)).rstrip(","))
    if cutoff_hz > 0.0:
        print("every lane through a single pole at %.2f GHz" % (cutoff_hz / 1e9))

    print()
    print("IN-BAND BOUND, cyclostationary Gaussian model, both bins of a pair below the edge")
    edges = (3.0e9, 3.1e9, 3.2e9)
    print("  m " + "".join("      edge %.1f GHz          " % (edge / 1e9) for edge in edges))
    print("    " + "  fs/dof  fs lane  (known) " * len(edges))
    print("    " + "   gain nuisance    gain   " * len(edges))
    inband = {}
    totals = np.zeros((len(edges), 2, 2))
    for m in range(1, LANES // 2 + 1):
        row = ""
        for i, edge in enumerate(edges):
            matrix = fisher(m, grid, samples, "gaussian", edge)
            inband[m, edge] = matrix
            nuisance, known, _ = skew_bound(matrix)
            shares = lane_share(m, nuisance)**2, lane_share(m, known)**2
            totals[i, 0] += shares
            if m >= 3:
                totals[i, 1] += shares
            row += " %8.3g %8.3g %8.3g " % (dof_rms(nuisance) / FS, lane_share(m, nuisance) / FS,
                                           lane_share(m, known) / FS)
        print("  %d %s" % (m, row))
    for j, label in enumerate(("all", "3-8")):
        print("  %s " % label + "".join("         %8.3g %8.3g " % tuple(np.sqrt(totals[i, j]) / FS)
                                        for i in range(len(edges))) + "  fs rms per lane")

    print()
    print("GUARD-BAND BOUND, regression on the known input, gain nuisance")
    lows = (3.2e9, 3.3e9, 3.4e9)
    print("  m " + "".join("        from %.1f GHz         " % (low / 1e9) for low in lows))
    print("   " + "  det/P0P2  fs/dof  fs lane " * len(lows))
    guard_total = np.zeros(len(lows))
    combined_total = 0.0
    for m in range(1, LANES // 2 + 1):
        row = ""
        for i, low in enumerate(lows):
            matrix = fisher(m, grid, samples, "regression", low)
            nuisance, _, ratio = skew_bound(matrix)
            if i == 0:
                both, _, _ = skew_bound(matrix + inband[m, low])
                combined_total += lane_share(m, both)**2
            guard_total[i] += lane_share(m, nuisance)**2
            row += " %9.5f %7.3f %8.3f " % (ratio, dof_rms(nuisance) / FS, lane_share(m, nuisance) / FS)
        print("  %d%s" % (m, row))
    print("  all" + "".join(" %26.3f " % value for value in np.sqrt(guard_total) / FS) + " fs rms per lane")
    print("  in-band below 3.2 GHz and guard band together: %.3f fs rms per lane" %
          (np.sqrt(combined_total) / FS))
    print("  det/P0P2 is det(M)/(P0 P2), the skew information left when the gain is unknown.")
    print("  At m = 8 the unknowns are real and the two images are in quadrature, so it is 1.")


# MONTE CARLO
# Short records with exact per-lane delays and gains, rounding and thermal
# noise. In-band: one Fisher-scoring step from zero on the cross-periodogram
# score. Guard band: least squares on the observed in-band bins. Both estimate
# every pattern, and the error is compared with the bound for the record.


def record(rng, samples, signal, gains, skews):
    freq = np.fft.rfftfreq(samples) * SAMPLE_RATE
    density = signal[:len(freq)]
    spectrum = np.sqrt(samples * density / 2.0) * (rng.standard_normal(len(freq)) +
                                                    1j * rng.standard_normal(len(freq)))
    lane = np.arange(samples) % LANES
    y = np.zeros(samples)
    for k in range(LANES):
        delayed = np.fft.irfft(spectrum * np.exp(2j * np.pi * freq * skews[k]), samples)
        y[lane == k] = (1.0 + gains[k]) * delayed[lane == k]
    y += THERMAL_RMS * rng.standard_normal(samples)
    return np.fft.fft(np.floor(y + 0.5))


def pattern_values(lanes):
    k = np.arange(LANES)
    return {m: np.sum(lanes * np.exp(-2j * np.pi * m * k / LANES)) / LANES for m in range(1, LANES // 2 + 1)}


def lane_values(patterns):
    k = np.arange(LANES)
    values = np.zeros(LANES)
    for m, value in patterns.items():
        scale = 1.0 if m == LANES // 2 else 2.0
        values += scale * np.real(value * np.exp(2j * np.pi * m * k / LANES))
    return values


def skew_part(m, theta):
    half = len(theta) // 2
    return theta[half] + (1j * theta[half + 1] if half == 2 else 0.0)


# Score weights of one pattern, the same for every record
def score_kernels(m, grid, edge):
    freq, signal, floor = grid
    samples = len(freq)
    w = 2.0 * np.pi * freq
    total = samples * (signal + floor)
    inband = np.abs(freq) < edge
    kernels = []
    for d in differences(m):
        forward = derivative(m, d, w)
        backward = derivative(m, (LANES - d) % LANES, shifted(w, d))
        change = samples * (forward * signal + shifted(signal, d) * np.conj(backward))
        kernels.append((d, change * (inband & shifted(inband, d)) / (total * shifted(total, d))))
    return kernels


def inband_estimate(spectrum, kernels, matrices):
    estimate = {}
    for m, matrix in matrices.items():
        score = sum(np.real((kernel * spectrum) @ np.conj(shifted(spectrum, d))) for d, kernel in kernels[m])

        # The score sums both halves of the spectrum, as does twice the matrix
        estimate[m] = skew_part(m, np.linalg.solve(2.0 * matrix, score))
    return estimate


def guard_estimate(spectrum, grid, edge):
    freq = grid[0]
    w = 2.0 * np.pi * freq
    rows = freq >= edge
    observed = np.where(np.abs(freq) < SIGNAL_EDGE, spectrum, 0.0)
    columns, sizes = [], {}
    for m in range(1, LANES // 2 + 1):
        parts = 0
        for d in differences(m):
            parts = parts + shifted(derivative(m, d, w) * observed, -d)
        columns += list(parts[:, rows])
        sizes[m] = len(parts)
    design = np.array(columns).T
    target = spectrum[rows]
    theta = np.linalg.lstsq(np.vstack([design.real, design.imag]),
                            np.concatenate([target.real, target.imag]), rcond=None)[0]
    estimate, start = {}, 0
    for m, size in sizes.items():
        estimate[m] = skew_part(m, theta[start:start + size])
        start += size
    return estimate


def monte_carlo(records, samples, seed, cutoff_hz):
    rng = np.random.default_rng(seed)
    grid = spectra(samples, cutoff_hz)
    gains = rng.uniform(-1e-4, 1e-4, LANES)
    skews = rng.uniform(-30e-15, 30e-15, LANES)
    truth = pattern_values(skews)
    patterns = range(1, LANES // 2 + 1)
    estimators = (("in-band to 3.0 GHz", "gaussian", 3.0e9), ("in-band to 3.2 GHz", "gaussian", 3.2e9),
                  ("guard from 3.2 GHz", "regression", 3.2e9))
    errors = {}
    bounds = {}
    matrices = {}
    kernels = {}
    for name, kind, edge in estimators:
        matrices[name] = {m: fisher(m, grid, samples, kind, edge) for m in patterns}
        if kind == "gaussian":
            kernels[name] = {m: score_kernels(m, grid, edge) for m in patterns}
        bounds[name] = {m: skew_bound(matrix) for m, matrix in matrices[name].items()}
        errors[name] = []
    for _ in range(records):
        spectrum = record(rng, samples, grid[1], gains, skews)
        for name, kind, edge in estimators:
            if kind == "gaussian":
                estimate = inband_estimate(spectrum, kernels[name], matrices[name])
            else:
                estimate = guard_estimate(spectrum, grid, edge)
            errors[name].append({m: estimate[m] - truth[m] for m in patterns})

    print()
    print("MONTE CARLO, %d records of %d samples, skews up to 30 fs, gains up to 1e-4" % (records, samples))
    print("  estimator            quantity       bound  measured  ratio    mean  spread")
    print("                                       (fs)      (fs)       error (fs)  of mean")
    for name, _, _ in estimators:
        # Patterns whose skew is lost in the gain are left out of the lane figure
        kept = [m for m in patterns if bounds[name][m][2] > 1e-6]
        rows = []
        for m in (1, 3, 8):
            if m in kept:
                values = np.array([error[m].real for error in errors[name]])
                rows.append(("re T_%d" % m, np.sqrt(bounds[name][m][0][0, 0]), values[:, None]))
        label = "per lane" + ("" if len(kept) == len(patterns) else " (%d-8)" % kept[0])
        lanes = np.array([lane_values({m: error[m] for m in kept}) for error in errors[name]])
        bound = np.sqrt(sum(lane_share(m, bounds[name][m][0])**2 for m in kept))
        rows.append((label, bound, lanes))
        for label, bound, values in rows:
            measured = np.sqrt(np.mean(values**2))
            bias = np.sqrt(np.mean(np.mean(values, axis=0)**2))
            print("  %-19s  %-14s %6.1f %9.1f %6.2f %7.1f %7.1f" %
                  (name, label, bound / FS, measured / FS, measured / bound, bias / FS,
                   bound / np.sqrt(records) / FS))
    print("  mean error is the rms over lanes of the mean over records, spread is the bound over")
    print("  the square root of the records, and a measured/bound ratio has a spread of about %.0f %%" %
          (100.0 / np.sqrt(2.0 * records)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--records", type=int, default=200, help="Monte Carlo records, 0 to skip")
    parser.add_argument("--samples", type=int, default=1 << 14, help="samples per record")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cutoff-ghz", type=float, default=0.0, help="lane single-pole bandwidth")
    args = parser.parse_args()
    tables(args.cutoff_ghz * 1e9)
    if args.records > 0:
        monte_carlo(args.records, args.samples, args.seed, args.cutoff_ghz * 1e9)
    return 0


if __name__ == "__main__":
    sys.exit(main())
