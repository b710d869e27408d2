#!/usr/bin/env python3
"""PAPR at a CCDF level and per-carrier EVM of a signal against the ideal OFDM symbols."""

import argparse
import json
import sys

import numpy as np

CCDF_LEVEL = 1e-4


def load_signal(path, offset=0, count=None):
    raw = np.fromfile(path, dtype="<i2").astype(float)
    signal = raw[0::2] + 1j * raw[1::2]
    signal = signal[offset:]
    return signal if count is None else signal[:count]


def papr_db(signal, level=CCDF_LEVEL):
    power = np.abs(signal) ** 2
    return 10 * np.log10(np.quantile(power, 1 - level) / np.mean(power))


def evm(signal, ideal):
    """Per-carrier rms EVM in percent: raw, after one complex gain, after a per-subcarrier equalizer."""
    data = ideal["data"]
    fft_size = int(ideal["fft_size"])
    subcarriers = int(ideal["subcarriers"])
    bin_gain = float(ideal["bin_gain"])
    starts = ideal["starts"]
    carriers, symbols, _ = data.shape

    error_power = np.zeros(carriers)
    ref_power = np.zeros((carriers, subcarriers))
    cross = np.zeros((carriers, subcarriers), complex)
    seen_power = np.zeros((carriers, subcarriers))
    oob_power = 0.0
    occupied = np.zeros(fft_size, bool)
    for c in range(carriers):
        bins = int(ideal["centre_bins"][c]) + np.arange(subcarriers) - subcarriers // 2
        occupied[bins % fft_size] = True

    # adjacent channels of the carrier width next to the outermost carriers
    spacing = int(round(100e6 / 30e3))
    adjacent = [int(np.min(ideal["centre_bins"])) - spacing, int(np.max(ideal["centre_bins"])) + spacing]
    adjacent_power = np.zeros(2)

    for n in range(symbols):
        start = int(starts[n])
        if start + fft_size > len(signal):
            raise ValueError("signal shorter than the frame")
        spectrum = np.fft.fft(signal[start:start + fft_size])
        oob_power += np.sum(np.abs(spectrum[~occupied]) ** 2)
        for a, centre in enumerate(adjacent):
            bins = centre + np.arange(subcarriers) - subcarriers // 2
            adjacent_power[a] += np.sum(np.abs(spectrum[bins % fft_size]) ** 2)
        for c in range(carriers):
            bins = int(ideal["centre_bins"][c]) + np.arange(subcarriers) - subcarriers // 2
            seen = spectrum[bins % fft_size]
            ref = data[c, n] * bin_gain
            error_power[c] += np.sum(np.abs(seen - ref) ** 2)
            ref_power[c] += np.abs(ref) ** 2
            cross[c] += seen * np.conj(ref)
            seen_power[c] += np.abs(seen) ** 2

    raw = 100 * np.sqrt(error_power / ref_power.sum(axis=1))

    # one complex gain per carrier
    gain = cross.sum(axis=1) / ref_power.sum(axis=1)
    residual = seen_power.sum(axis=1) - np.abs(cross.sum(axis=1)) ** 2 / ref_power.sum(axis=1)
    gain_corrected = 100 * np.sqrt(np.maximum(residual, 0.0) / (np.abs(gain) ** 2 * ref_power.sum(axis=1)))

    # least-squares zero-forcing equalizer per subcarrier over all symbols, as the nr evm definition
    channel = cross / ref_power
    residual = np.maximum(seen_power - np.abs(cross) ** 2 / ref_power, 0.0) / np.abs(channel) ** 2
    equalized = 100 * np.sqrt(residual.sum(axis=1) / ref_power.sum(axis=1))

    carrier_power = seen_power.sum(axis=1)
    oob_dbc = 10 * np.log10(oob_power / np.sum(carrier_power) + 1e-30)
    aclr_db = 10 * np.log10(np.min(carrier_power) / (np.max(adjacent_power) + 1e-30))
    return raw, gain_corrected, equalized, oob_dbc, aclr_db


def measure(signal, ideal):
    raw, gain_corrected, equalized, oob_dbc, aclr_db = evm(signal, ideal)
    return {
        "papr_db": float(papr_db(signal)),
        "evm_pct": [float(v) for v in equalized],
        "evm_raw_pct": [float(v) for v in raw],
        "evm_gain_pct": [float(v) for v in gain_corrected],
        "oob_dbc": float(oob_dbc),
        "aclr_db": float(aclr_db),
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ideal", required=True, help="ideal.npz from gen_ofdm.py")
    parser.add_argument("--signal", required=True, help="int16 I/Q pairs, aligned to the stimulus")
    parser.add_argument("--offset", type=int, default=0, help="leading samples to skip")
    args = parser.parse_args()

    ideal = np.load(args.ideal)
    signal = load_signal(args.signal, args.offset)
    json.dump(measure(signal, ideal), sys.stdout)
    print()


if __name__ == "__main__":
    main()
