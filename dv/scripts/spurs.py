#!/usr/bin/env python3
import json
import sys

import numpy as np

LANES = 16
FULL_SCALE = 2048.0


def dbfs(amplitude):
    return 20.0 * np.log10(max(amplitude, 1e-12) / FULL_SCALE)


def fold(freq, rate):
    freq = freq % rate
    return rate - freq if freq > rate / 2 else freq


def main(path):
    with open(path) as handle:
        meta = json.load(handle)
    rate = meta["sample_rate"]
    samples = np.fromfile(meta["samples"], dtype="<i2").astype(float) / 16.0
    points = len(samples)
    if meta.get("coherent", True):
        window = np.ones(points)
        lobe = 0
    else:
        x = np.arange(points) / points
        window = (0.35875 - 0.48829 * np.cos(2 * np.pi * x) + 0.14128 * np.cos(4 * np.pi * x)
                  - 0.01168 * np.cos(6 * np.pi * x))
        lobe = 5
    spectrum = np.fft.rfft(samples * window)
    power = np.abs(spectrum) ** 2
    scale = 4.0 / (points * np.sum(window ** 2))

    def measure(freq):
        centre = int(round(freq / rate * points))
        low, high = max(centre - lobe, 0), min(centre + lobe, points // 2)
        edge = 0.25 if centre in (0, points // 2) else 1.0
        return np.sqrt(edge * scale * np.sum(power[low:high + 1]))

    # Noise allowance from the spectrum's median bin
    floor = np.sqrt(scale * np.median(power[1:]) / np.log(2.0)) * np.sqrt(2 * lobe + 1)
    allowance = 5.0 * floor

    offsets = np.asarray(meta["offset_lsb"])
    offset_dft = np.fft.fft(offsets) / LANES
    rows = []
    for p in range(1, LANES // 2 + 1):
        predicted = abs(offset_dft[p]) * (1.0 if p == LANES // 2 else 2.0)
        rows.append(("offset", p, p * rate / LANES, predicted))
    for tone in meta["tones"]:
        pattern = np.asarray(tone["pattern_re"]) + 1j * np.asarray(tone["pattern_im"])
        dft = np.fft.fft(pattern) / LANES
        amplitude = FULL_SCALE * 10 ** (tone["dbfs"] / 20.0)
        for p in range(1, LANES):
            freq = fold(tone["freq_hz"] + p * rate / LANES, rate)
            rows.append(("image", p, freq, amplitude * abs(dft[p])))

    bound_miss, target_miss, worst = [], [], (-999.0, 0.0)
    for kind, p, freq, predicted in rows:
        got = measure(freq)
        level = dbfs(got)
        if level > worst[0]:
            worst = (level, freq)
        if meta.get("two_sided") and predicted > 4 * allowance and got < predicted - allowance:
            bound_miss.append(f"{kind} p={p} {freq / 1e6:.1f} MHz at {level:.1f} dBFS, "
                              f"predicted {dbfs(predicted):.1f} dBFS")
        elif got > predicted + allowance:
            bound_miss.append(f"{kind} p={p} {freq / 1e6:.1f} MHz at {level:.1f} dBFS, "
                              f"bound {dbfs(predicted + allowance):.1f} dBFS")
        if level > meta["target_dbfs"]:
            target_miss.append(f"{kind} p={p} {freq / 1e6:.1f} MHz at {level:.1f} dBFS")

    for line in bound_miss:
        print(f"bound miss: {line}")
    for line in target_miss:
        print(f"target miss: {line}")
    print(f"SPURS worst_dbfs={worst[0]:.1f} worst_mhz={worst[1] / 1e6:.1f} "
          f"floor_dbfs={dbfs(floor):.1f} bound_miss={len(bound_miss)} "
          f"target_miss={len(target_miss)}")
    return 1 if bound_miss else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
