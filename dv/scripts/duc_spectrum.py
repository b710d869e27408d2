#!/usr/bin/env python3
"""Spectral check of one chain's DAC output carrying a single tone carrier.

The capture holds one DAC beat per line as 16 hexadecimal digits of o_dac_tdata
({Q1, I1, Q0, I0}). Lines starting with '#' are ignored. The carrier is the
strongest tone. Interpolation images lie at the carrier plus multiples of the
input rate. Every other spur is counted against the NCO limit.
"""

import argparse
import sys

import numpy as np

OUTPUT_RATE = 737.28e6
INPUT_RATE = 122.88e6
IMAGE_LIMIT_DBC = -70.0
SPUR_LIMIT_DBC = -90.0
MIN_SAMPLES = 8192
KAISER_BETA = 38.0


def fail(message):
    print(f"duc_spectrum: error: {message}", file=sys.stderr)
    sys.exit(2)


def read_capture(path):
    try:
        with open(path, encoding="ascii") as handle:
            lines = handle.read().splitlines()
    except (OSError, UnicodeDecodeError) as error:
        fail(f"cannot read {path}: {error}")

    words = []
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        if len(text) != 16:
            fail(f"{path}:{number}: expected 16 hex digits, got '{text}'")
        try:
            words.append(int(text, 16))
        except ValueError:
            fail(f"{path}:{number}: not hexadecimal: '{text}'")
    if not words:
        fail(f"{path}: no samples")

    beats = np.array(words, dtype=np.uint64)
    lanes = np.empty((beats.size, 4), dtype=np.int64)
    for lane in range(4):
        field = ((beats >> np.uint64(16 * lane)) & np.uint64(0xFFFF)).astype(np.int64)
        lanes[:, lane] = np.where(field >= 0x8000, field - 0x10000, field)
    # sample 0 first in time: I0, Q0, I1, Q1 from bit 0 up
    samples = np.empty(2 * beats.size, dtype=np.complex128)
    samples[0::2] = lanes[:, 0] + 1j * lanes[:, 1]
    samples[1::2] = lanes[:, 2] + 1j * lanes[:, 3]
    return samples / 32768.0


def band_peak(power_db, centre, half_width):
    size = power_db.size
    index = np.arange(centre - half_width, centre + half_width + 1) % size
    return float(np.max(power_db[index])), index


def analyse(samples, skip, mainlobe):
    samples = samples[skip:]
    if samples.size < MIN_SAMPLES:
        fail(f"{samples.size} samples after the first {skip}, at least {MIN_SAMPLES} needed")
    if not np.any(samples):
        fail("the capture is all zero")

    size = samples.size
    window = np.kaiser(size, KAISER_BETA)
    spectrum = np.fft.fft(samples * window)
    power = np.abs(spectrum) ** 2
    power_db = 10.0 * np.log10(power + 1e-300)

    carrier_bin = int(np.argmax(power))
    carrier_db, carrier_index = band_peak(power_db, carrier_bin, mainlobe)
    bin_hz = OUTPUT_RATE / size
    carrier_hz = carrier_bin * bin_hz
    if carrier_hz >= OUTPUT_RATE / 2:
        carrier_hz -= OUTPUT_RATE

    excluded = np.zeros(size, dtype=bool)
    excluded[carrier_index] = True

    images = []
    for multiple in range(1, int(round(OUTPUT_RATE / INPUT_RATE))):
        centre = int(round(carrier_bin + multiple * INPUT_RATE / bin_hz)) % size
        level, index = band_peak(power_db, centre, mainlobe)
        excluded[index] = True
        images.append((multiple, level - carrier_db))

    rest = np.where(excluded, -np.inf, power_db)
    spur_bin = int(np.argmax(rest))
    spur_dbc = float(rest[spur_bin] - carrier_db)
    spur_hz = spur_bin * bin_hz
    if spur_hz >= OUTPUT_RATE / 2:
        spur_hz -= OUTPUT_RATE

    carrier_dbfs = 10.0 * np.log10(np.max(power) / (np.sum(window) ** 2))
    return carrier_hz, carrier_dbfs, images, spur_hz, spur_dbc


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("capture", help="DAC capture, one 64-bit beat per line in hex")
    parser.add_argument("--skip", type=int, default=0, help="samples to drop at the start")
    parser.add_argument("--mainlobe", type=int, default=16, help="half width of a tone in bins")
    parser.add_argument("--expect-hz", type=float, help="carrier frequency the test programmed")
    args = parser.parse_args()

    samples = read_capture(args.capture)
    carrier_hz, carrier_dbfs, images, spur_hz, spur_dbc = analyse(samples, args.skip, args.mainlobe)

    ok = True
    print(f"carrier {carrier_hz / 1e6:.4f} MHz at {carrier_dbfs:.2f} dBFS, {samples.size - args.skip} samples")
    if args.expect_hz is not None:
        tolerance = 2 * args.mainlobe * OUTPUT_RATE / (samples.size - args.skip)
        if abs(carrier_hz - args.expect_hz) > tolerance:
            print(f"FAIL carrier expected at {args.expect_hz / 1e6:.4f} MHz")
            ok = False

    worst_image = max(level for _, level in images)
    for multiple, level in images:
        print(f"image +{multiple} x {INPUT_RATE / 1e6:.2f} MHz: {level:.1f} dBc")
    verdict = "pass" if worst_image <= IMAGE_LIMIT_DBC else "FAIL"
    print(f"{verdict} worst image {worst_image:.1f} dBc, limit {IMAGE_LIMIT_DBC:.0f} dBc")
    ok = ok and worst_image <= IMAGE_LIMIT_DBC

    verdict = "pass" if spur_dbc <= SPUR_LIMIT_DBC else "FAIL"
    print(f"{verdict} worst other spur {spur_dbc:.1f} dBc at {spur_hz / 1e6:.4f} MHz, limit {SPUR_LIMIT_DBC:.0f} dBc")
    ok = ok and spur_dbc <= SPUR_LIMIT_DBC

    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
