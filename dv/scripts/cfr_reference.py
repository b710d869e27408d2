#!/usr/bin/env python3
"""Ideal in-band CFR references on the OFDM stimulus: iterated clip and filter, and the least-noise correction."""

import argparse
import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ofdm_metrics  # noqa: E402

PAPR_TARGET_DB = 7.5
SELF_CHECK_DBC = -100.0
CHANNEL_HZ = 100e6
SCS = 30e3
SWEEP_DB = [7.2, 7.3, 7.4, 7.45, 7.5, 7.55, 7.6, 7.7]
SEARCH_STEPS = 8
# the references whose correction stays on the occupied subcarriers
IN_BAND_KEYS = ["clip_filter", "least_noise", "least_noise_allowance"]


class Reference:

    def __init__(self, stimulus_dir):
        self.ideal = np.load(os.path.join(stimulus_dir, "ideal.npz"))
        self.signal = ofdm_metrics.load_signal(os.path.join(stimulus_dir, "stimulus.bin"))
        self.fft_size = int(self.ideal["fft_size"])
        self.starts = [int(s) for s in self.ideal["starts"]]
        self.cp_lengths = [int(c) for c in self.ideal["cp_lengths"]]
        self.rms = np.sqrt(np.mean(np.abs(self.signal) ** 2))
        self.bodies = np.stack([self.signal[s:s + self.fft_size] for s in self.starts])

        subcarriers = int(self.ideal["subcarriers"])
        self.occupied = self.band(subcarriers)
        self.channel = self.band(2 * int(CHANNEL_HZ / 2 / SCS) + 1)

        # body samples that a cyclic prefix repeats
        self.copies = np.ones(self.bodies.shape, int)
        for n, cp in enumerate(self.cp_lengths):
            self.copies[n, -cp:] = 2

    def band(self, width):
        mask = np.zeros(self.fft_size, bool)
        for centre in self.ideal["centre_bins"]:
            mask[(int(centre) + np.arange(width) - width // 2) % self.fft_size] = True
        return mask

    def project(self, values, mask):
        spectrum = np.fft.fft(values, axis=1)
        spectrum[:, ~mask] = 0
        return np.fft.ifft(spectrum, axis=1)

    def rebuild(self, bodies):
        out = np.empty(len(self.signal), complex)
        for body, start, cp in zip(bodies, self.starts, self.cp_lengths):
            out[start - cp:start] = body[-cp:]
            out[start:start + self.fft_size] = body
        return out

    def papr(self, bodies):
        return float(ofdm_metrics.papr_db(to_samples(self.rebuild(bodies))))

    def clip_and_filter(self, threshold_db, mask, max_iterations=200, settle_db=1e-4):
        # the clipping noise of each pass goes back onto the allowed bins only, so the correction
        # y - x never leaves them
        limit = self.rms * 10 ** (threshold_db / 20)
        bodies = self.bodies
        history = [self.papr(bodies)]
        for _ in range(max_iterations):
            clipped = clip(bodies, limit)
            bodies = self.bodies + self.project(clipped - self.bodies, mask)
            history.append(self.papr(bodies))
            if history[-2] - history[-1] < settle_db:
                break
        return bodies, {"iterations": len(history) - 1, "last_change_db": history[-2] - history[-1],
                        "papr_history_db": history}

    def least_noise(self, threshold_db, exempt=None, max_iterations=600, tolerance=1e-4):
        # dykstra's alternating projection between the peak-limited set and the signal plus in-band
        # corrections converges to the member of both closest to the input, which is the smallest
        # in-band correction that keeps every sample (but the exempt ones) at or under the limit
        limit = self.rms * 10 ** (threshold_db / 20)
        bodies = self.bodies.copy()
        clip_memory = np.zeros_like(bodies)
        band_memory = np.zeros_like(bodies)
        for iteration in range(1, max_iterations + 1):
            clipped = clip(bodies + clip_memory, limit, exempt)
            clip_memory = bodies + clip_memory - clipped
            moved = clipped + band_memory
            bodies = self.bodies + self.project(moved - self.bodies, self.occupied)
            band_memory = moved - bodies
            magnitude = np.abs(bodies) if exempt is None else np.abs(bodies[~exempt])
            if np.max(magnitude) <= limit * (1 + tolerance):
                break
        over_db = 20 * np.log10(np.max(magnitude) / limit)
        return bodies, {"iterations": iteration, "worst_over_db": float(over_db)}

    def largest_allowance(self, level=ofdm_metrics.CCDF_LEVEL):
        # the largest input samples, their prefix copies counted, that the ccdf level leaves free
        count = len(self.signal)
        allowed = count - 1 - int(np.ceil((count - 1) * (1 - level)))
        order = np.argsort(np.abs(self.bodies).ravel())[::-1]
        exempt = np.zeros(self.bodies.size, bool)
        used = 0
        for index in order:
            weight = int(self.copies.ravel()[index])
            if used + weight > allowed:
                break
            exempt[index] = True
            used += weight
        return exempt.reshape(self.bodies.shape), used

    def added_outside_dbc(self, bodies, mask):
        noise = np.fft.fft(bodies - self.bodies, axis=1)
        carrier = np.fft.fft(self.bodies, axis=1)
        return 10 * np.log10(np.sum(np.abs(noise[:, ~mask]) ** 2) / np.sum(np.abs(carrier[:, self.occupied]) ** 2)
                             + 1e-300)

    def measure(self, bodies):
        rounded = to_samples(self.rebuild(bodies))
        figures = ofdm_metrics.measure(rounded, self.ideal)
        figures["papr_x4_db"] = float(papr_interpolated(rounded))
        return figures


def to_samples(signal):
    # 16-bit output as the twin writes it
    return np.clip(np.floor(signal.real + 0.5), -32768, 32767) + 1j * np.clip(np.floor(signal.imag + 0.5), -32768, 32767)


def clip(values, limit, exempt=None):
    magnitude = np.abs(values)
    over = magnitude > limit
    if exempt is not None:
        over &= ~exempt
    out = values.copy()
    out[over] *= limit / magnitude[over]
    return out


def papr_interpolated(signal, factor=4, level=ofdm_metrics.CCDF_LEVEL):
    # zero-padded spectrum of the whole record, so the one wrap-around edge is the only artefact
    spectrum = np.fft.fft(signal)
    count = len(signal)
    padded = np.zeros(count * factor, complex)
    half = count // 2
    padded[:half] = spectrum[:half]
    padded[-half:] = spectrum[-half:]
    return ofdm_metrics.papr_db(np.fft.ifft(padded))


def search(run, low_db, high_db, steps):
    # highest threshold whose output papr stays at or under the target
    best = None
    for _ in range(steps):
        middle = (low_db + high_db) / 2
        bodies, info = run(middle)
        papr = info["papr_db"]
        if papr <= PAPR_TARGET_DB:
            best = (middle, bodies, info)
            low_db = middle
        else:
            high_db = middle
    return best


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stimulus-dir", required=True, help="output folder of gen_ofdm.py")
    parser.add_argument("--out", help="json file of the results")
    parser.add_argument("--sweep-db", default=",".join(str(v) for v in SWEEP_DB))
    parser.add_argument("--search-steps", type=int, default=SEARCH_STEPS)
    args = parser.parse_args()
    return run(args.stimulus_dir, [float(v) for v in args.sweep_db.split(",")], args.search_steps, args.out)


def run(stimulus_dir, sweep_db, search_steps, out_path=None):
    started = time.time()
    reference = Reference(stimulus_dir)
    results = {"samples": len(reference.signal), "symbols": len(reference.starts),
               "input_papr_db": float(ofdm_metrics.papr_db(reference.signal))}

    def clip_filter(threshold_db, mask=reference.occupied):
        bodies, info = reference.clip_and_filter(threshold_db, mask)
        info["papr_db"] = info["papr_history_db"][-1]
        return bodies, info

    def noise_least(threshold_db, exempt=None):
        bodies, info = reference.least_noise(threshold_db, exempt)
        info["papr_db"] = reference.papr(bodies)
        return bodies, info

    print("clip and filter onto the occupied subcarriers, iterated until the PAPR settles")
    print("clip dB  passes  PAPR dB  EVM %          raw %          ACLR dB")
    sweep = []
    for threshold_db in sweep_db:
        bodies, info = clip_filter(threshold_db)
        figures = reference.measure(bodies)
        sweep.append({"thresh_db": threshold_db, "iterations": info["iterations"], **figures})
        print(f"{threshold_db:7.3f}  {info['iterations']:6d}  {figures['papr_db']:7.3f}  "
              f"{figures['evm_pct'][0]:5.3f} / {figures['evm_pct'][1]:5.3f}  "
              f"{figures['evm_raw_pct'][0]:5.3f} / {figures['evm_raw_pct'][1]:5.3f}  {figures['aclr_db']:7.1f}")
    results["clip_filter_sweep"] = sweep

    exempt, exempt_samples = reference.largest_allowance()
    results["allowance_samples"] = exempt_samples
    methods = [
        ("clip_filter", "clip and filter, occupied subcarriers", clip_filter, reference.occupied),
        ("least_noise", "least in-band noise, every sample limited", noise_least, reference.occupied),
        ("least_noise_allowance", f"least in-band noise, {exempt_samples} largest samples free",
         lambda t: noise_least(t, exempt), reference.occupied),
        ("clip_filter_channel", "clip and filter, whole channel width",
         lambda t: clip_filter(t, reference.channel), reference.channel),
    ]

    failed = False
    print(f"at PAPR <= {PAPR_TARGET_DB} dB (0.01% CCDF, {len(reference.signal)} samples at 737.28 Msps)")
    for key, title, method, mask in methods:
        found = search(method, 7.3, 7.6, search_steps)
        if found is None:
            print(f"{title}: no threshold reaches the PAPR target")
            failed = True
            continue
        threshold_db, bodies, info = found
        figures = reference.measure(bodies)
        outside = float(reference.added_outside_dbc(bodies, mask))
        outside_occupied = float(reference.added_outside_dbc(bodies, reference.occupied))
        entry = {"thresh_db": threshold_db, **{k: v for k, v in info.items() if k != "papr_history_db"},
                 **figures, "added_outside_dbc": outside, "added_outside_occupied_dbc": outside_occupied}
        results[key] = entry
        detail = (f"{info['iterations']} passes, last change {info['last_change_db']:.5f} dB"
                  if "last_change_db" in info else
                  f"{info['iterations']} iterations, worst sample {info['worst_over_db']:+.4f} dB over the limit")
        print(f"{title}: clip {threshold_db:.4f} dB, {detail}, PAPR {figures['papr_db']:.3f} dB "
              f"({figures['papr_x4_db']:.3f} dB at 4x), EVM {figures['evm_pct'][0]:.2f}% / "
              f"{figures['evm_pct'][1]:.2f}%, ACLR {figures['aclr_db']:.1f} dB, added noise outside "
              f"the allowed bins {outside:.1f} dBc")
        if outside > SELF_CHECK_DBC:
            print(f"{title}: FAIL, added noise outside the allowed bins above {SELF_CHECK_DBC} dBc")
            failed = True

        # the guard-band noise of the whole-channel run must show up in the occupied-band check
        if key not in IN_BAND_KEYS:
            seen = outside_occupied > SELF_CHECK_DBC
            print(f"{title}: added noise outside the occupied subcarriers {outside_occupied:.1f} dBc, "
                  f"{'seen' if seen else 'FAIL, not seen'} by the self-check")
            failed |= not seen

    results["seconds"] = round(time.time() - started, 1)
    if out_path:
        with open(out_path, "w") as handle:
            json.dump(results, handle, indent=1)
    return results, failed


if __name__ == "__main__":
    _, failed = main()
    sys.exit(1 if failed else 0)
