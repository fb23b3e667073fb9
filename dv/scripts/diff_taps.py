#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

import numpy as np

HALF = 7             # taps either side of the centre
SHIFT = 15           # taps at 2^-15
BAND_EDGE = 0.4444   # of the sample rate, 3.2 GHz at 7.2 GHz
GRID = 1000          # frequencies in the band, DC left out

# Lawson's reweighting is stopped well before it reaches the equiripple fit.
# The rounded taps are the same from about 140 to 200 passes on any grid of
# 200 to 2000 points, so the count is not critical.
PASSES = 160

PACKAGE = Path(__file__).resolve().parents[2] / "rtl" / "bdl_pkg.sv"


# The response of sum h[i] (y[n+i] - y[n-i]) is 2j sum h[i] sin(w i), and the
# fit is on its error relative to the derivative j w
def design():
    freq = np.linspace(0.0, BAND_EDGE, GRID + 1)[1:]
    omega = 2.0 * np.pi * freq
    index = np.arange(1, HALF + 1)
    basis = 2.0 * np.sin(np.outer(omega, index)) / omega[:, None]
    weight = np.full(len(freq), 1.0 / len(freq))
    for _ in range(PASSES):
        root = np.sqrt(weight)
        taps, *_ = np.linalg.lstsq(basis * root[:, None], root, rcond=None)
        weight *= np.abs(basis @ taps - 1.0)
        weight /= weight.sum()
    root = np.sqrt(weight)
    taps, *_ = np.linalg.lstsq(basis * root[:, None], root, rcond=None)
    return [int(v) for v in np.round(taps * 2**SHIFT)]


def worst_error(taps):
    freq = np.linspace(0.0, BAND_EDGE, 20001)[1:]
    omega = 2.0 * np.pi * freq
    index = np.arange(1, HALF + 1)
    response = 2.0 * np.sin(np.outer(omega, index)) @ (np.array(taps) / 2**SHIFT)
    return np.abs(response / omega - 1.0).max()


def package_taps(path):
    text = path.read_text()
    block = re.search(r"DIFF_TAP\[1:DIFF_HALF\]\s*=\s*'\{(.*?)\};", text, re.S)
    if block is None:
        raise SystemExit(f"no DIFF_TAP table in {path}")
    return [int(sign + value) for sign, value in re.findall(r"(-?)\d+'sd(\d+)", block.group(1))]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true", help="compare with DIFF_TAP in the package")
    args = parser.parse_args()
    taps = design()
    print("h[1..%d] at 2^-%d: %s" % (HALF, SHIFT, ", ".join(map(str, taps))))
    print("worst relative error to %.4f of the sample rate: %.2f %%" %
          (BAND_EDGE, 100.0 * worst_error(taps)))
    if not args.check:
        return 0
    shipped = package_taps(PACKAGE)
    if shipped != taps:
        print("DIFF_TAP differs: %s" % ", ".join(map(str, shipped)))
        return 1
    print("DIFF_TAP matches")
    return 0


if __name__ == "__main__":
    sys.exit(main())
