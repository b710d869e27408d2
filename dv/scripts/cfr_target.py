#!/usr/bin/env python3
"""Crest-factor target: the OFDM stimulus through three RTL CFR stages at the operating point."""

import argparse
import json
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ofdm_metrics  # noqa: E402

TARGET_NAME = "cfr-crest-factor"
INVARIANT_KEYS = ("samples", "judged", "over", "excused", "violations", "worst_over_lsb", "first_violations")
STAGE_KEYS = ("thresh", "peaks", "dropped", "saturated", "clipped", "invariant_violations", "worst_margin_lsb",
              "peak_point_checks", "shoulders_over_threshold")


def known_target(path):
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        return any(line.startswith(f"target|{TARGET_NAME}|") for line in handle)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--point", required=True, help="operating point json")
    parser.add_argument("--rtl", required=True, help="three-stage rtl runner")
    parser.add_argument("--twin", required=True, help="floating-point cfr runner")
    parser.add_argument("--work", required=True)
    parser.add_argument("--known-issues", default="")
    parser.add_argument("--result-file", default="")
    parser.add_argument("--seed", type=int, help="stimulus seed in place of the operating point's")
    parser.add_argument("--slots", type=int, help="stimulus length in slots in place of the operating point's")
    parser.add_argument("--bound-only", action="store_true",
                        help="judge the output invariant, the output bound and the model match only, "
                        "not the crest-factor target")
    args = parser.parse_args()
    status = run(args)
    if args.result_file:
        # a listed miss counts as neither passed nor failed
        line = {"pass": "1 passed, 0 failed", "known": "0 passed, 0 failed"}.get(status, "0 passed, 1 failed")
        with open(args.result_file, "w") as handle:
            handle.write(line + "\n")
    return 0 if status in ("pass", "known") else 1


def run(args):

    with open(args.point) as handle:
        point = json.load(handle)
    stimulus = dict(point["stimulus"])
    if args.seed is not None:
        stimulus["seed"] = args.seed
    if args.slots is not None:
        stimulus["slots"] = args.slots
    pulse = os.path.join(os.path.dirname(args.point), point["pulse"]["file"])
    thresholds = ",".join(str(t) for t in point["thresh"])
    os.makedirs(args.work, exist_ok=True)

    subprocess.run([sys.executable, os.path.join(os.path.dirname(__file__), "gen_ofdm.py"),
                    "--out", args.work, "--seed", str(stimulus["seed"]), "--slots", str(stimulus["slots"]),
                    "--backoff-db", str(stimulus["backoff_db"]),
                    "--centres-mhz=" + ",".join(str(c) for c in stimulus["centres_mhz"])],
                   check=True, stdout=subprocess.DEVNULL)
    stimulus_path = os.path.join(args.work, "stimulus.bin")
    ideal = np.load(os.path.join(args.work, "ideal.npz"))

    rtl_out = os.path.join(args.work, "rtl_out.bin")
    rtl = subprocess.run([args.rtl, "+verilator+rand+reset+2", "--stimulus", stimulus_path, "--pulse", pulse,
                          "--out", rtl_out, "--thresh", thresholds, "--window", str(point["window"])],
                         capture_output=True, text=True)
    sys.stderr.write(rtl.stderr)
    try:
        rtl_stats = json.loads(rtl.stdout.strip().splitlines()[-1])
        invariant = rtl_stats["invariant"]
        missing = [key for key in INVARIANT_KEYS if key not in invariant]
        missing += [key for stage in rtl_stats["stages"] for key in STAGE_KEYS if key not in stage]
    except (IndexError, KeyError, TypeError, json.JSONDecodeError):
        print(f"cfr-target: FAIL, the rtl run printed no statistics (exit {rtl.returncode})")
        return "fail"
    if missing or len(rtl_stats["stages"]) != 3:
        print(f"cfr-target: FAIL, the rtl statistics lack {', '.join(sorted(set(missing))) or 'a stage'}")
        return "fail"

    figures = {"input": ofdm_metrics.measure(ofdm_metrics.load_signal(stimulus_path), ideal),
               "rtl": ofdm_metrics.measure(ofdm_metrics.load_signal(rtl_out), ideal)}
    for name, generators in (("twin", point["generators"]), ("twin_unlimited", 0)):
        twin_out = os.path.join(args.work, f"{name}_out.bin")
        subprocess.run([args.twin, "--in", stimulus_path, "--out", twin_out, "--pulse", pulse,
                        "--thresh", thresholds, "--window", str(point["window"]),
                        "--generators", str(generators)], check=True, stdout=subprocess.DEVNULL)
        figures[name] = ofdm_metrics.measure(ofdm_metrics.load_signal(twin_out), ideal)

    print(f"rtl run: seed {stimulus['seed']}, {stimulus['slots']} slots, {rtl_stats['clocks']} clocks in "
          f"{rtl_stats['seconds']} s, {rtl_stats['model_mismatches']} differences from the bit-exact model, "
          f"{rtl_stats['invariant_checks']} samples checked against the output bound")
    for stage in rtl_stats["stages"]:
        print(f"  stage threshold {stage['thresh']}: {stage['peaks']} peaks, {stage['dropped']} dropped, "
              f"{stage['saturated']} saturated, {stage['clipped']} clipped samples, "
              f"{stage['invariant_violations']} samples over the output bound (closest "
              f"{stage['worst_margin_lsb']:+.2f} LSB), {stage['peak_point_checks']} peak points, "
              f"{stage['shoulders_over_threshold']} shoulder samples over threshold plus regrowth")
    print(f"output invariant: {invariant['judged']} of {invariant['samples']} valid samples judged, "
          f"{invariant['over']} over threshold plus 1 LSB (largest {invariant['worst_over_lsb']:+.2f} LSB), "
          f"{invariant['excused']} of them within 64 samples of a dropped peak, "
          f"{invariant['violations']} violations")
    for sample in invariant["first_violations"]:
        print(f"  violation: sample {sample['index']}, {sample['over_lsb']:+.2f} LSB over threshold "
              f"{sample['thresh']}")
    bound_violations = sum(stage["invariant_violations"] for stage in rtl_stats["stages"])
    print("EVM per carrier 0 / 1: after a per-subcarrier equalizer (the target's), raw, after one gain")
    print(f"{'signal':16s} {'PAPR dB':>8s} {'EVM %':>12s} {'raw %':>12s} {'gain %':>12s} {'ACLR dB':>8s}")
    for name, value in figures.items():
        evm = "{:.2f} / {:.2f}"
        print(f"{name:16s} {value['papr_db']:8.3f} {evm.format(*value['evm_pct']):>12s} "
              f"{evm.format(*value['evm_raw_pct']):>12s} {evm.format(*value['evm_gain_pct']):>12s} "
              f"{value['aclr_db']:8.1f}")

    failures = []
    if rtl.returncode != 0:
        failures.append(f"the rtl run returned {rtl.returncode}")
    if rtl_stats["model_mismatches"]:
        failures.append("the rtl differs from the bit-exact model")
    if bound_violations:
        failures.append("the model exceeds the output bound")
    # the bypass is never set in this run, so every valid output sample is judged
    if invariant["judged"] == 0 or invariant["judged"] != invariant["samples"]:
        failures.append("valid output samples are left unjudged")
    if invariant["violations"]:
        failures.append("the output invariant is violated")
    if failures:
        print("cfr-target: FAIL, " + ", ".join(failures))
        return "fail"
    if args.bound_only:
        print("cfr-target: PASS output invariant, output bound and model match")
        return "pass"

    rtl_fig = figures["rtl"]
    papr_ok = rtl_fig["papr_db"] <= point["papr_target_db"]
    evm_printed = [float(f"{value:.2f}") for value in rtl_fig["evm_pct"]]
    evm_ok = max(rtl_fig["evm_pct"]) <= point["evm_target_pct"]
    verdict = "PASS" if papr_ok and evm_ok else "MISS"
    print(f"cfr-target: {verdict} PAPR {rtl_fig['papr_db']:.3f} dB at 0.01% CCDF (target <= "
          f"{point['papr_target_db']}), equalized EVM {evm_printed[0]:.2f}% / {evm_printed[1]:.2f}% "
          f"per carrier (target <= {point['evm_target_pct']}%)")
    if verdict == "PASS":
        return "pass"
    if not papr_ok:
        print("cfr-target: FAIL, the PAPR target is missed, and no known issue covers it")
        return "fail"

    # a listed EVM miss covers its recorded figure as printed, and nothing above it
    recorded = point.get("evm_known_miss_pct")
    if not (args.known_issues and known_target(args.known_issues)):
        print("cfr-target: FAIL, the EVM target is missed")
        return "fail"
    if recorded is None:
        print(f"cfr-target: FAIL, {TARGET_NAME} is listed but the operating point records no EVM figure")
        return "fail"
    if max(evm_printed) > recorded:
        print(f"cfr-target: FAIL, the EVM is above the {recorded:.2f}% recorded for {TARGET_NAME}")
        return "fail"
    print(f"cfr-target: the EVM miss is listed as a known issue ({TARGET_NAME}, {recorded:.2f}% recorded)")
    return "known"


if __name__ == "__main__":
    sys.exit(main())
