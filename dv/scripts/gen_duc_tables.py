#!/usr/bin/env python3
"""Upconverter filter coefficients and NCO table for Crabapple-DFE.

Writes rtl/duc/crb_duc_coef_pkg.sv and dv/model/crb_duc_tables.h. With
--check it also measures the quantized design against the upconverter
targets and exits non-zero when one is missed or a committed output is stale.
"""

import argparse
import pathlib
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
SV_PATH = ROOT / "rtl" / "duc" / "crb_duc_coef_pkg.sv"
H_PATH = ROOT / "dv" / "model" / "crb_duc_tables.h"

# rates in MHz
INPUT_RATE = 122.88
OUTPUT_RATE = 6 * INPUT_RATE
BAND_EDGE = 49.14

COEF_W = 16
COEF_ONE = 1 << (COEF_W - 1)

# half-band: 24 taps in the filtering phase, a plain delay of 11 in the other
HB_TAPS = 24
HB_DELAY = 11

# x3 interpolator: 24 taps, 3 phases of 8
X3_TAPS = 24
X3_PHASES = 3

# NCO quarter-wave table and slope constant
NCO_INDEX_W = 8
NCO_TABLE_SIZE = 1 << NCO_INDEX_W
NCO_AMPLITUDE = 65534
NCO_FRAC_W = 7
NCO_SLOPE = 201
NCO_SLOPE_SHIFT = 24

# targets
IMAGE_TARGET_DB = -70.0
RIPPLE_TARGET_DB = 0.05
SPUR_TARGET_DBC = -90.0


def minimax(basis, desired, weight, iterations=500):
    """Lawson's iteratively reweighted least squares, minimax fit."""
    lawson = np.full(len(desired), 1.0 / len(desired))
    for _ in range(iterations):
        scale = np.sqrt(lawson) * weight
        coef, *_ = np.linalg.lstsq(basis * scale[:, None], desired * scale, rcond=None)
        error = np.abs(basis @ coef - desired) * weight
        lawson = lawson * error
        lawson /= lawson.sum()
    return coef


def design_half_band():
    """Filtering phase of the half-band, a delay of 11.5 input samples."""
    omega = np.linspace(0.0, 2 * np.pi * BAND_EDGE / INPUT_RATE, 4000)
    half = HB_TAPS // 2
    basis = 2 * np.cos(np.outer(omega, (HB_TAPS - 1) / 2 - np.arange(half)))
    coef = minimax(basis, np.ones_like(omega), np.ones_like(omega))
    return np.concatenate([coef, coef[::-1]])


def design_x3():
    """Linear-phase low-pass at 737.28 Msps with a passband gain of 3."""
    passband = np.linspace(0.0, BAND_EDGE / OUTPUT_RATE, 2000)
    stopband = np.linspace((2 * INPUT_RATE - BAND_EDGE) / OUTPUT_RATE, 0.5, 6000)
    grid = np.concatenate([passband, stopband])
    half = X3_TAPS // 2
    basis = 2 * np.cos(2 * np.pi * np.outer(grid, (X3_TAPS - 1) / 2 - np.arange(half)))
    desired = np.concatenate([np.full(len(passband), 3.0), np.zeros(len(stopband))])
    weight = np.concatenate([np.ones(len(passband)), np.full(len(stopband), 3.0)])
    coef = minimax(basis, desired, weight)
    return np.concatenate([coef, coef[::-1]])


def quantize_half_band(ideal):
    """Round to Q1.15 and trim so that the taps sum to exactly one."""
    half = HB_TAPS // 2
    taps = np.round(ideal[:half] * COEF_ONE).astype(np.int64)
    omega = np.linspace(0.0, 2 * np.pi * BAND_EDGE / INPUT_RATE, 2000)
    basis = 2 * np.cos(np.outer(omega, (HB_TAPS - 1) / 2 - np.arange(half)))

    def worst(candidate):
        return np.max(np.abs(basis @ candidate / COEF_ONE - 1.0))

    while 2 * taps.sum() != COEF_ONE:
        step = 1 if 2 * taps.sum() < COEF_ONE else -1
        trials = []
        for index in range(half):
            trial = taps.copy()
            trial[index] += step
            trials.append((worst(trial), index))
        taps[min(trials)[1]] += step
    return np.concatenate([taps, taps[::-1]])


def quantize_x3(ideal):
    """Round to Q1.15, keep symmetry, and make every phase sum to exactly one.

    Phases 0 and 2 mirror each other and phase 1 mirrors itself, so phase 0 is
    trimmed tap by tap and phase 1 in mirrored pairs.
    """
    scaled = ideal * COEF_ONE
    taps = np.round(scaled).astype(np.int64)
    groups = [
        ([k for k in range(0, X3_TAPS, X3_PHASES)], 1),
        ([k for k in range(1, X3_TAPS // 2, X3_PHASES)], 2),
    ]
    for members, weight in groups:
        while weight * taps[members].sum() != COEF_ONE:
            step = 1 if weight * taps[members].sum() < COEF_ONE else -1
            residue = step * (scaled[members] - taps[members])
            taps[members[int(np.argmax(residue))]] += step
        for k in members:
            taps[X3_TAPS - 1 - k] = taps[k]
    return taps


def nco_table():
    angle = (np.arange(NCO_TABLE_SIZE) + 0.5) * (np.pi / 2) / NCO_TABLE_SIZE
    return np.round(NCO_AMPLITUDE * np.sin(angle)).astype(np.int64)


def nco(phase, table):
    """Bit-exact sine and cosine of 32-bit phases, as the RTL computes them."""
    phase = np.asarray(phase, dtype=np.int64) & 0xFFFFFFFF
    quadrant = phase >> 30
    index = (phase >> (32 - 2 - NCO_INDEX_W)) & (NCO_TABLE_SIZE - 1)
    frac = (phase >> (32 - 2 - NCO_INDEX_W - NCO_FRAC_W)) & ((1 << NCO_FRAC_W) - 1)
    offset = 2 * frac + 1 - (1 << NCO_FRAC_W)
    slope = offset * NCO_SLOPE
    sine_table = table[index]
    cosine_table = table[NCO_TABLE_SIZE - 1 - index]
    half = 1 << (NCO_SLOPE_SHIFT - 1)
    sine = (sine_table * (1 << (NCO_SLOPE_SHIFT - 1)) + slope * cosine_table + half) >> NCO_SLOPE_SHIFT
    cosine = (cosine_table * (1 << (NCO_SLOPE_SHIFT - 1)) - slope * sine_table + half) >> NCO_SLOPE_SHIFT
    out_sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [sine, cosine, -sine], -cosine)
    out_cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [cosine, -sine, -cosine], sine)
    return out_cos, out_sin


def composite_response(hb_taps, x3_taps, freq):
    """Gain of the half-band and x3 chain at 737.28 Msps, input sample weight one."""
    omega = 2 * np.pi * np.asarray(freq) / OUTPUT_RATE
    # half-band at 245.76 Msps: G(z^2) + z^-(2 * HB_DELAY + 1)
    omega_hb = 3 * omega
    branch = np.exp(-1j * np.outer(2 * omega_hb, np.arange(HB_TAPS))) @ hb_taps
    half_band = branch + np.exp(-1j * omega_hb * (2 * HB_DELAY + 1))
    x3 = np.exp(-1j * np.outer(omega, np.arange(X3_TAPS))) @ x3_taps
    return half_band * x3


def filter_figures(hb_taps, x3_taps):
    """Passband ripple and the worst image of a tone anywhere in the band."""
    tones = np.linspace(-BAND_EDGE, BAND_EDGE, 2001)
    carrier = np.abs(composite_response(hb_taps, x3_taps, tones))
    ripple = 20 * np.log10(carrier / 6.0)
    worst_image = -np.inf
    for k in range(1, 6):
        image = np.abs(composite_response(hb_taps, x3_taps, tones + k * INPUT_RATE))
        worst_image = max(worst_image, np.max(20 * np.log10(image / carrier)))
    # half-band images alone, at 245.76 Msps
    omega = 2 * np.pi * tones / (2 * INPUT_RATE)
    branch = np.exp(-1j * np.outer(2 * omega, np.arange(HB_TAPS))) @ hb_taps
    delay = np.exp(-1j * omega * (2 * HB_DELAY + 1))
    hb_image = np.max(20 * np.log10(np.maximum(np.abs(branch - delay), 1e-30) / np.abs(branch + delay)))
    # x3 alone, stopband against passband gain
    stop = np.linspace(2 * INPUT_RATE - BAND_EDGE, OUTPUT_RATE / 2, 4001)
    x3_stop = np.abs(np.exp(-1j * np.outer(2 * np.pi * stop / OUTPUT_RATE, np.arange(X3_TAPS))) @ x3_taps)
    x3_image = 20 * np.log10(np.max(x3_stop) / 3.0)
    return {
        "ripple_min_db": float(ripple.min()),
        "ripple_max_db": float(ripple.max()),
        "image_db": float(worst_image),
        "hb_image_db": float(hb_image),
        "x3_image_db": float(x3_image),
    }


def nco_figures(table):
    """Worst spur of the complex NCO output over a set of frequency words.

    Each word is a multiple of 2^32 / 2^20 that leaves the truncated phase
    bits in use, so the sequence repeats within the transform and needs no
    window.
    """
    points = 1 << 20
    step = 1 << (32 - 20)
    rng = np.random.default_rng(1)
    multiples = [1 << 12, 3 << 10, 0x15555, 0x0AAAB, 0x20001, 0x0CCCD, 0x40001, 0x7FFFF]
    multiples += [int(m) | 1 for m in rng.integers(1, 1 << 19, 40)]
    worst = -np.inf
    worst_word = 0
    for multiple in multiples:
        word = multiple * step
        phase = (np.arange(points, dtype=np.int64) * word) & 0xFFFFFFFF
        cosine, sine = nco(phase, table)
        spectrum = np.abs(np.fft.fft(cosine + 1j * sine)) ** 2
        peak = int(np.argmax(spectrum))
        carrier = spectrum[peak]
        spectrum[peak] = 0.0
        spur = 10 * np.log10(spectrum.max() / carrier)
        if spur > worst:
            worst = spur
            worst_word = word
    # every table phase and offset, against the ideal at the same phase
    phase = np.arange(1 << 17, dtype=np.int64) << 15
    cosine, sine = nco(phase, table)
    ideal = 32767 * np.exp(1j * 2 * np.pi * (phase + (1 << 14)) / 2**32)
    error = np.max(np.abs(cosine + 1j * sine - ideal))
    # first quadrant before the sign, must stay within 1 to 32767 for the RTL widths
    first = phase[phase < (1 << 30)]
    cosine, sine = nco(first, table)
    return {"spur_dbc": float(worst), "spur_word": worst_word, "max_error_lsb": float(error),
            "min": int(min(cosine.min(), sine.min())), "max": int(max(cosine.max(), sine.max()))}


def sv_array(values, width, signed):
    kind = "logic signed" if signed else "logic"
    items = [f"{width}'sd{v}" if signed and v >= 0 else (f"-{width}'sd{-v}" if signed else f"{width}'d{v}")
             for v in values]
    # one entry per line, as the formatter lays out the file
    return kind, ",\n".join("      " + item for item in items)


def render_sv(hb_taps, x3_taps, table):
    hb_kind, hb_body = sv_array(hb_taps, COEF_W, True)
    x3_kind, x3_body = sv_array(x3_taps, COEF_W, True)
    nco_kind, nco_body = sv_array(table, 16, False)
    return f"""// generated by dv/scripts/gen_duc_tables.py, do not edit
package crb_duc_coef_pkg;

  localparam int COEF_W = {COEF_W};

  // half-band, filtering phase, Q1.15
  localparam int HB_TAPS = {HB_TAPS};
  localparam int HB_DELAY = {HB_DELAY};
  localparam {hb_kind} [COEF_W-1:0] HB_COEF[HB_TAPS] = '{{
{hb_body}
  }};

  // x3 interpolator, tap 3 * i + phase, Q1.15
  localparam int X3_TAPS = {X3_TAPS};
  localparam int X3_PHASES = {X3_PHASES};
  localparam int X3_PHASE_TAPS = {X3_TAPS // X3_PHASES};
  localparam {x3_kind} [COEF_W-1:0] X3_COEF[X3_TAPS] = '{{
{x3_body}
  }};

  // NCO quarter wave, sin((i + 0.5) * pi / 512) * {NCO_AMPLITUDE}
  localparam int NCO_INDEX_W = {NCO_INDEX_W};
  localparam int NCO_TABLE_SIZE = {NCO_TABLE_SIZE};
  localparam int NCO_FRAC_W = {NCO_FRAC_W};
  localparam int NCO_SLOPE = {NCO_SLOPE};
  localparam int NCO_SLOPE_SHIFT = {NCO_SLOPE_SHIFT};
  localparam {nco_kind} [15:0] NCO_TABLE[NCO_TABLE_SIZE] = '{{
{nco_body}
  }};

endpackage
"""


NUMBER = re.compile(r"-?\d+(?:\.\d+)?(?:e[-+]?\d+)?")


def same_tables(committed, generated):
    """Equal text, except that unquantized coefficients may differ in their last digits.

    The minimax fit runs in floating point, so another NumPy or BLAS build can
    move the ideal coefficients by a few ulp. The integers must match exactly.
    """
    if committed == generated:
        return True
    if NUMBER.sub("#", committed) != NUMBER.sub("#", generated):
        return False
    for old, new in zip(NUMBER.findall(committed), NUMBER.findall(generated)):
        if "." in old or "." in new or "e" in old or "e" in new:
            if abs(float(old) - float(new)) > 1e-9:
                return False
        elif old != new:
            return False
    return True


def c_array(values, fmt):
    items = [fmt(v) for v in values]
    return "\n".join("    " + ", ".join(items[s:s + 8]) + "," for s in range(0, len(items), 8))


def render_header(hb_ideal, hb_taps, x3_ideal, x3_taps, table):
    ideal = lambda v: f"{v:.17g}"
    integer = lambda v: f"{v}"
    return f"""// generated by dv/scripts/gen_duc_tables.py, do not edit
#ifndef CRB_DUC_TABLES_H
#define CRB_DUC_TABLES_H

#include <cstdint>

namespace crb {{
namespace duc {{

constexpr int COEF_W = {COEF_W};

// half-band, filtering phase, Q1.15, and its plain-delay phase
constexpr int HB_TAPS = {HB_TAPS};
constexpr int HB_DELAY = {HB_DELAY};
constexpr int16_t HB_COEF[HB_TAPS] = {{
{c_array(hb_taps, integer)}
}};
constexpr double HB_COEF_IDEAL[HB_TAPS] = {{
{c_array(hb_ideal, ideal)}
}};

// x3 interpolator, tap 3 * i + phase, Q1.15
constexpr int X3_TAPS = {X3_TAPS};
constexpr int X3_PHASES = {X3_PHASES};
constexpr int X3_PHASE_TAPS = {X3_TAPS // X3_PHASES};
constexpr int16_t X3_COEF[X3_TAPS] = {{
{c_array(x3_taps, integer)}
}};
constexpr double X3_COEF_IDEAL[X3_TAPS] = {{
{c_array(x3_ideal, ideal)}
}};

// NCO quarter wave, sin((i + 0.5) * pi / 512) * {NCO_AMPLITUDE}
constexpr int NCO_INDEX_W = {NCO_INDEX_W};
constexpr int NCO_TABLE_SIZE = {NCO_TABLE_SIZE};
constexpr int NCO_FRAC_W = {NCO_FRAC_W};
constexpr int NCO_SLOPE = {NCO_SLOPE};
constexpr int NCO_SLOPE_SHIFT = {NCO_SLOPE_SHIFT};
constexpr int NCO_AMPLITUDE = {NCO_AMPLITUDE};
constexpr uint16_t NCO_TABLE[NCO_TABLE_SIZE] = {{
{c_array(table, integer)}
}};

}}  // namespace duc
}}  // namespace crb

#endif
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="measure the targets and compare with the committed outputs")
    parser.add_argument("--result-file", type=pathlib.Path,
                        help="with --check, also write the closing result line to this file")
    args = parser.parse_args()

    hb_ideal = design_half_band()
    hb_taps = quantize_half_band(hb_ideal)
    x3_ideal = design_x3()
    x3_taps = quantize_x3(x3_ideal)
    table = nco_table()

    outputs = {
        SV_PATH: render_sv(hb_taps, x3_taps, table),
        H_PATH: render_header(hb_ideal, hb_taps, x3_ideal, x3_taps, table),
    }

    if not args.check:
        for path, text in outputs.items():
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(text)
        return 0

    quantized = filter_figures(hb_taps / COEF_ONE, x3_taps / COEF_ONE)
    ideal = filter_figures(hb_ideal, x3_ideal)
    spur = nco_figures(table)
    print(f"passband ripple, quantized: {quantized['ripple_min_db']:+.4f} to {quantized['ripple_max_db']:+.4f} dB")
    print(f"worst image, quantized: {quantized['image_db']:.1f} dBc (ideal {ideal['image_db']:.1f} dBc)")
    print(f"half-band image, quantized: {quantized['hb_image_db']:.1f} dBc")
    print(f"x3 stopband, quantized: {quantized['x3_image_db']:.1f} dB")
    print(f"nco worst spur: {spur['spur_dbc']:.1f} dBc at word 0x{spur['spur_word']:08x}")
    print(f"nco peak error: {spur['max_error_lsb']:.2f} LSB, first quadrant {spur['min']} to {spur['max']}")

    checks = []
    for path, text in outputs.items():
        name = str(path.relative_to(ROOT))
        checks.append((f"{name} matches the generator", path.exists() and same_tables(path.read_text(), text)))
    checks.append((f"images at most {IMAGE_TARGET_DB} dBc", quantized["image_db"] <= IMAGE_TARGET_DB))
    checks.append((f"passband ripple within +-{RIPPLE_TARGET_DB} dB",
                   max(-quantized["ripple_min_db"], quantized["ripple_max_db"]) <= RIPPLE_TARGET_DB))
    checks.append((f"nco spurs at most {SPUR_TARGET_DBC} dBc", spur["spur_dbc"] <= SPUR_TARGET_DBC))
    checks.append(("nco first quadrant within 0 to 32767", spur["min"] >= 0 and spur["max"] <= 32767))
    failures = [name for name, passed in checks if not passed]
    for name, passed in checks:
        print(("PASS: " if passed else "FAIL: ") + name)
    summary = f"{len(checks) - len(failures)} passed, {len(failures)} failed"
    print(summary)
    if args.result_file:
        args.result_file.write_text(summary + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
