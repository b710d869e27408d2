#!/usr/bin/env python3
"""Two-carrier NR 256QAM OFDM stimulus for the crest-factor measurements."""

import argparse
import json
import os

import numpy as np

SAMPLE_RATE = 737.28e6
SCS = 30e3
FFT_SIZE = int(round(SAMPLE_RATE / SCS))
RATE_RATIO = FFT_SIZE // 4096
CP_NORMAL = 288 * RATE_RATIO
CP_LONG = 352 * RATE_RATIO
SYMBOLS_PER_SLOT = 14
PRB = 273
SUBCARRIERS = 12 * PRB
FULL_SCALE = 32768


def qam256(rng, count):
    levels = np.arange(-15, 16, 2)
    i = rng.choice(levels, count)
    q = rng.choice(levels, count)
    return (i + 1j * q) / np.sqrt(170.0)


def carrier_bins(centre_bin):
    # the nr carrier centre falls on subcarrier 1638 of 3276
    return centre_bin + np.arange(SUBCARRIERS) - SUBCARRIERS // 2


def build(seed, slots, centres_hz):
    rng = np.random.default_rng(seed)
    centre_bins = [int(round(f / SCS)) for f in centres_hz]
    symbols = slots * SYMBOLS_PER_SLOT
    data = np.zeros((len(centre_bins), symbols, SUBCARRIERS), complex)
    pieces = []
    starts = []
    cp_lengths = []
    position = 0

    for n in range(symbols):
        spectrum = np.zeros(FFT_SIZE, complex)
        for c, centre in enumerate(centre_bins):
            data[c, n] = qam256(rng, SUBCARRIERS)
            spectrum[carrier_bins(centre) % FFT_SIZE] = data[c, n]
        body = np.fft.ifft(spectrum)
        cp = CP_LONG if n % SYMBOLS_PER_SLOT == 0 else CP_NORMAL
        pieces.append(body[-cp:])
        pieces.append(body)
        starts.append(position + cp)
        cp_lengths.append(cp)
        position += cp + FFT_SIZE

    return np.concatenate(pieces), data, centre_bins, starts, cp_lengths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--slots", type=int, default=2)
    parser.add_argument("--backoff-db", type=float, default=15.0,
                        help="rms level below full scale")
    parser.add_argument("--centres-mhz", default="-50.01,50.01")
    args = parser.parse_args()

    centres = [float(v) * 1e6 for v in args.centres_mhz.split(",")]
    signal, data, centre_bins, starts, cp_lengths = build(args.seed, args.slots, centres)

    rms = np.sqrt(np.mean(np.abs(signal) ** 2))
    gain = 10 ** (-args.backoff_db / 20) / rms
    scaled = signal * gain * FULL_SCALE
    quantized = np.stack([np.round(scaled.real), np.round(scaled.imag)], axis=1)
    clipped = int(np.sum(np.abs(quantized) > FULL_SCALE - 1))
    if clipped:
        raise SystemExit(f"gen_ofdm: {clipped} values clip at {args.backoff_db} dB back-off")

    os.makedirs(args.out, exist_ok=True)
    quantized.astype("<i2").tofile(os.path.join(args.out, "stimulus.bin"))

    # ideal bin value of the unnormalized fft, in lsb units
    np.savez(os.path.join(args.out, "ideal.npz"),
             data=data,
             bin_gain=gain * FULL_SCALE,
             centre_bins=np.array(centre_bins),
             starts=np.array(starts),
             cp_lengths=np.array(cp_lengths),
             fft_size=FFT_SIZE,
             subcarriers=SUBCARRIERS)

    summary = {
        "samples": int(len(signal)),
        "seed": args.seed,
        "backoff_db": args.backoff_db,
        "centre_bins": centre_bins,
        "papr_db_peak": float(10 * np.log10(np.max(np.abs(scaled) ** 2) / np.mean(np.abs(scaled) ** 2))),
    }
    with open(os.path.join(args.out, "stimulus.json"), "w") as handle:
        json.dump(summary, handle, indent=1)
    print(json.dumps(summary))


if __name__ == "__main__":
    main()
