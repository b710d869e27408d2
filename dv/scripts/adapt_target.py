#!/usr/bin/env python3
"""Closed-loop linearization targets: ACLR and NMSE of the PA output after each adaptation iteration."""

import argparse
import glob
import json
import os
import re
import subprocess
import sys

import numpy as np

SAMPLE_RATE = 737.28e6
CENTRES_HZ = (-50.01e6, 50.01e6)
CHANNEL_HZ = 100e6
OCCUPIED_HZ = 98.28e6
SEGMENT = 8192
# the PA output follows the DPD input by about 65 samples
MAX_LAG = 128
# fractional delay search of the NMSE: interpolator taps and steps per sample
FIR_TAPS = 32
FRACTION_STEPS = 64

ACLR_TARGET_DB = 48.0
NMSE_TARGET_DB = -38.0
ITERATIONS = 5
ITERATION_CLOCKS = 150000
UNCORRECTED_DB = 33.0
UNCORRECTED_TOLERANCE_DB = 1.5
TARGET_NAME = "adapt-linearization"
# seed 1 keeps the default carrier data of gen_carriers.py
STIMULUS_SEED_BASE = 20261220


def load(path):
    """Recorded samples: float32 triplets of I and Q for the DPD input u, the PA input and the PA output."""
    raw = np.fromfile(path, dtype="<f4").reshape(-1, 6)
    u = raw[:, 0] + 1j * raw[:, 1]
    x = raw[:, 2] + 1j * raw[:, 3]
    y = raw[:, 4] + 1j * raw[:, 5]
    return u, x, y


def aclr_db(signal):
    """Worst carrier power over the stronger adjacent channel, Welch average with a Kaiser window."""
    count = len(signal) // SEGMENT
    if count < 2:
        raise ValueError("recording shorter than two segments")
    window = np.kaiser(SEGMENT, 10.0)
    power = np.zeros(SEGMENT)
    for n in range(count):
        power += np.abs(np.fft.fft(signal[n * SEGMENT:(n + 1) * SEGMENT] * window)) ** 2
    freq = np.fft.fftfreq(SEGMENT, 1 / SAMPLE_RATE)

    def band(centre):
        return power[np.abs(freq - centre) <= OCCUPIED_HZ / 2].sum()

    carriers = [band(c) for c in CENTRES_HZ]
    adjacent = [band(min(CENTRES_HZ) - CHANNEL_HZ), band(max(CENTRES_HZ) + CHANNEL_HZ)]
    return 10 * np.log10(min(carriers) / max(adjacent))


def nmse_db(reference, output):
    """Error of the PA output against the DPD input after the best whole-sample delay and complex gain."""
    length = len(reference) - MAX_LAG
    ref = reference[:length]
    best = None
    for lag in range(MAX_LAG + 1):
        seen = output[lag:lag + length]
        gain = np.vdot(ref, seen) / np.vdot(ref, ref)
        error = np.sum(np.abs(seen - gain * ref) ** 2) / np.sum(np.abs(gain * ref) ** 2)
        if best is None or error < best[0]:
            best = (error, lag)
    return 10 * np.log10(best[0]), best[1]


def delayed(signal, delay):
    """The signal delayed by a delay of at least FIR_TAPS / 2 samples, with a Kaiser-windowed sinc of FIR_TAPS taps."""
    whole = int(np.floor(delay))
    t = np.arange(FIR_TAPS) - (FIR_TAPS // 2 - 1) - (delay - whole)
    window = np.i0(8.0 * np.sqrt(np.clip(1.0 - (t / (FIR_TAPS / 2)) ** 2, 0.0, None))) / np.i0(8.0)
    taps = np.sinc(t) * window * (np.abs(t) < FIR_TAPS / 2)
    taps /= taps.sum()
    out = np.zeros_like(signal)
    shift = whole - (FIR_TAPS // 2 - 1)
    filtered = np.convolve(signal, taps)[:len(signal)]
    out[shift:] = filtered[:len(signal) - shift]
    return out


def fractional_nmse_db(reference, output, lag):
    """Error after the best delay in steps of 1/64 sample within one sample of the whole-sample lag, and the
    best complex gain, over the samples that every candidate delay covers."""
    first, last = MAX_LAG + FIR_TAPS, len(output) - FIR_TAPS
    seen = output[first:last]
    best = None
    for step in range(-FRACTION_STEPS, FRACTION_STEPS + 1):
        delay = lag + step / FRACTION_STEPS
        if delay < FIR_TAPS // 2:
            continue
        ref = delayed(reference, delay)[first:last]
        gain = np.vdot(ref, seen) / np.vdot(ref, ref)
        error = np.sum(np.abs(seen - gain * ref) ** 2) / np.sum(np.abs(gain * ref) ** 2)
        if best is None or error < best[0]:
            best = (error, delay)
    return 10 * np.log10(best[0]), best[1]


def self_check(work):
    """The fractional search must find a known delay on its grid, applied by a phase shift in frequency to a
    recorded input, exactly and with an error under -60 dB."""
    paths = sorted(glob.glob(os.path.join(work, "chain*_iter*.bin")))
    if not paths:
        return False, "no recording for the self-check"
    u, _, _ = load(paths[0])
    delay = 65 + 19 / FRACTION_STEPS
    spectrum = np.fft.fft(u) * np.exp(-2j * np.pi * np.fft.fftfreq(len(u)) * delay)
    shifted = np.fft.ifft(spectrum) * (0.8 - 0.3j)
    whole_db, lag = nmse_db(u, shifted)
    frac_db, found = fractional_nmse_db(u, shifted, lag)
    ok = abs(found - delay) < 0.5 / FRACTION_STEPS and frac_db <= -60.0
    return ok, (f"self-check: a delay of {delay:.4f} samples applied by phase shift found at {found:.4f}, "
                f"NMSE {frac_db:.2f} dB (whole-sample {whole_db:.2f} dB at {lag})")


def measure(work):
    figures = {}
    for path in sorted(glob.glob(os.path.join(work, "chain*_iter*.bin"))):
        match = re.search(r"chain(\d+)_iter(\d+)\.bin$", path)
        chain, iteration = int(match.group(1)), int(match.group(2))
        u, x, y = load(path)
        whole_db, lag = nmse_db(u, y)
        nmse, delay = fractional_nmse_db(u, y, lag)
        figures.setdefault(chain, {})[iteration] = {
            "aclr_db": float(aclr_db(y)), "nmse_db": float(nmse), "delay": float(delay),
            "whole_nmse_db": float(whole_db), "lag": int(lag),
            "pa_in_aclr_db": float(aclr_db(x)), "peak_in": float(np.max(np.abs(x)))}
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tb", required=True, help="shipped testbench binary")
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=1, help="testbench seed, and carrier data seed above the base")
    parser.add_argument("--pa", choices=("polynomial", "wiener"), default="polynomial", help="testbench PA model")
    parser.add_argument("--target-name", default=TARGET_NAME, help="name of the run in the known-issues list")
    parser.add_argument("--pulse", required=True, help="CFR pulse of the operating point")
    parser.add_argument("--known-issues", default="")
    parser.add_argument("--result-file", default="")
    parser.add_argument("--measure-only", action="store_true", help="judge recordings already in --work")
    args = parser.parse_args()

    os.makedirs(args.work, exist_ok=True)
    here = os.path.dirname(os.path.abspath(__file__))
    passed, failed = 0, 0
    tb_ok = True
    log_path = os.path.join(args.work, "tb.log")
    if not args.measure_only:
        for old in glob.glob(os.path.join(args.work, "chain*_iter*.bin")):
            os.remove(old)
        subprocess.run([sys.executable, os.path.join(here, "gen_carriers.py"), "--out",
                        os.path.join(args.work, "stimulus"), "--seed", str(STIMULUS_SEED_BASE + args.seed)],
                       check=True, stdout=subprocess.DEVNULL)
        with open(log_path, "w") as log:
            run = subprocess.run([args.tb, "+test=adapt_target", f"+seed={args.seed}", "+verilator+rand+reset+2",
                                  "+stimulus=" + os.path.join(args.work, "stimulus"), "+record=" + args.work,
                                  "+pulse=" + args.pulse, "+pa=" + args.pa],
                                 stdout=log, stderr=subprocess.STDOUT)
        with open(log_path) as log:
            text = log.read()
        result = [line for line in text.splitlines() if line.startswith("RESULT")]
        print(result[0] if result else f"adapt-target: the testbench printed no RESULT line (exit {run.returncode})")
        tb_ok = bool(result) and " PASS " in result[0]
    else:
        text = open(log_path).read() if os.path.exists(log_path) else ""

    # iteration clocks as the testbench measured them at the ports
    clocks = {}
    for match in re.finditer(r"^ITERATION chain=(\d+) iteration=(\d+) clocks=(\d+)", text, re.M):
        clocks.setdefault(int(match.group(1)), {})[int(match.group(2))] = int(match.group(3))

    figures = measure(args.work)
    if not figures:
        print("adapt-target: no recordings to judge")
        tb_ok = False
    print(f"{'chain':>5s} {'iter':>4s} {'ACLR dB':>8s} {'NMSE dB':>8s} {'delay':>8s} {'whole dB':>8s} {'lag':>4s} "
          f"{'clocks':>8s} {'PA-in ACLR':>10s} {'peak in':>8s}")
    for chain in sorted(figures):
        for iteration in sorted(figures[chain]):
            f = figures[chain][iteration]
            cycles = clocks.get(chain, {}).get(iteration, "")
            print(f"{chain:5d} {iteration:4d} {f['aclr_db']:8.2f} {f['nmse_db']:8.2f} {f['delay']:8.4f} "
                  f"{f['whole_nmse_db']:8.2f} {f['lag']:4d} {cycles!s:>8s} {f['pa_in_aclr_db']:10.2f} {f['peak_in']:8.3f}")

    def judge(ok, text):
        nonlocal passed, failed
        passed, failed = (passed + 1, failed) if ok else (passed, failed + 1)
        print(("PASS " if ok else "FAIL ") + text)

    # the measurement itself, judged apart so that no listed miss covers it
    check_ok, check_text = self_check(args.work)
    print(("PASS " if check_ok else "FAIL ") + check_text)

    for chain in sorted(figures):
        runs = figures[chain]
        if 0 in runs:
            judge(abs(runs[0]["aclr_db"] - UNCORRECTED_DB) <= UNCORRECTED_TOLERANCE_DB,
                  f"chain {chain}: uncorrected ACLR {runs[0]['aclr_db']:.2f} dB, PA tuned to about {UNCORRECTED_DB} dB")
        last = runs.get(ITERATIONS)
        if last is None:
            judge(False, f"chain {chain}: no recording after iteration {ITERATIONS}")
            continue
        judge(last["aclr_db"] >= ACLR_TARGET_DB,
              f"chain {chain}: ACLR {last['aclr_db']:.2f} dB after {ITERATIONS} iterations (target >= {ACLR_TARGET_DB})")
        judge(last["nmse_db"] <= NMSE_TARGET_DB,
              f"chain {chain}: NMSE {last['nmse_db']:.2f} dB after {ITERATIONS} iterations at a delay of "
              f"{last['delay']:.4f} samples (target <= {NMSE_TARGET_DB}; {last['whole_nmse_db']:.2f} dB after the best "
              f"whole-sample delay)")
        spans = clocks.get(chain, {})
        worst = max(spans.values()) if spans else None
        judge(len(spans) >= ITERATIONS and worst <= ITERATION_CLOCKS,
              f"chain {chain}: longest iteration {worst} clocks from capture start to LUT swap over {len(spans)} "
              f"iterations (target <= {ITERATION_CLOCKS})")

    # a miss that the known-issues list carries is reported but does not fail the run
    known = 0
    if failed and args.known_issues and os.path.exists(args.known_issues):
        with open(args.known_issues) as handle:
            if any(line.startswith(f"target|{args.target_name}|") for line in handle):
                print(f"adapt-target: {failed} misses listed as a known issue ({args.target_name})")
                known, failed = failed, 0

    # a testbench or self-check failure is never a listed miss
    for ok in (tb_ok, check_ok):
        if ok:
            passed += 1
        else:
            failed += 1

    with open(os.path.join(args.work, "figures.json"), "w") as handle:
        json.dump({"figures": figures, "clocks": clocks}, handle, indent=1)
    line = f"{passed} passed, {failed} failed"
    print(line + (f" ({known} known)" if known else ""))
    if args.result_file:
        with open(args.result_file, "w") as handle:
            handle.write(line + "\n")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
