#!/usr/bin/env python3
"""Sweep of the floating-point CFR over thresholds, grouping window and pulse design."""

import argparse
import itertools
import json
import os
import subprocess
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_cfr_pulse  # noqa: E402
import ofdm_metrics  # noqa: E402

FULL_SCALE = 32768
PAPR_TARGET_DB = 7.5
EVM_TARGET_PCT = 2.0
# cfr noise is kept 10 dB under the 48 dBc linearization target, so it adds under 0.5 dB there
ACLR_FLOOR_DB = 58.0


def pulse_file(work, point):
    return os.path.join(work, f"pulse_{point['beta']}_{point['bw_scale']}.hex")


def write_pulse(work, point):
    bandwidth = 98.28e6 * point["bw_scale"]
    words = gen_cfr_pulse.quantize(gen_cfr_pulse.design(
        [-50.01e6, 50.01e6], [bandwidth] * 2, point["beta"]))
    with open(pulse_file(work, point), "w") as handle:
        gen_cfr_pulse.write_words(handle, words, f"--bandwidth-mhz {bandwidth / 1e6:.4f} x2 --beta {point['beta']}")


def run_point(job):
    tool, work, stimulus, ideal_path, rms, point = job
    tag = "_".join(f"{v}" for v in point.values()).replace(",", "-")
    pulse_path = pulse_file(work, point)
    out_path = os.path.join(work, f"out_{tag}.bin")

    thresholds = [round(rms * 10 ** (db / 20)) for db in point["thresh_db"]]
    result = subprocess.run(
        [tool, "--in", stimulus, "--out", out_path, "--pulse", pulse_path,
         "--thresh", ",".join(str(t) for t in thresholds),
         "--window", str(point["window"]), "--generators", str(point["generators"])],
        check=True, capture_output=True, text=True)
    stats = json.loads(result.stdout)
    figures = ofdm_metrics.measure(ofdm_metrics.load_signal(out_path), np.load(ideal_path))
    os.remove(out_path)
    return {**point, "thresh_lsb": thresholds, **figures,
            "dropped": [s["dropped"] for s in stats["stages"]]}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tool", required=True, help="crb_float_cfr_run")
    parser.add_argument("--stimulus-dir", required=True, help="output folder of gen_ofdm.py")
    parser.add_argument("--work", required=True)
    parser.add_argument("--backoff-db", type=float, default=15.0)
    parser.add_argument("--last-db", default="7.3,7.35,7.4,7.45")
    parser.add_argument("--step-db", default="0,0.2,0.4,0.7")
    parser.add_argument("--windows", default="4,8,16")
    parser.add_argument("--betas", default="2,4,6")
    parser.add_argument("--bw-scales", default="0.97,1.0,1.03")
    parser.add_argument("--generators", default="8,0")
    args = parser.parse_args()

    os.makedirs(args.work, exist_ok=True)
    rms = FULL_SCALE * 10 ** (-args.backoff_db / 20)
    stimulus = os.path.join(args.stimulus_dir, "stimulus.bin")
    ideal_path = os.path.join(args.stimulus_dir, "ideal.npz")

    def floats(text):
        return [float(v) for v in text.split(",")]

    points = []
    for last, step, window, beta, scale, generators in itertools.product(
            floats(args.last_db), floats(args.step_db), [int(v) for v in args.windows.split(",")],
            floats(args.betas), floats(args.bw_scales), [int(v) for v in args.generators.split(",")]):
        points.append({"thresh_db": [last + 2 * step, last + step, last], "window": window,
                       "beta": beta, "bw_scale": scale, "generators": generators})

    for point in points:
        if not os.path.exists(pulse_file(args.work, point)):
            write_pulse(args.work, point)

    jobs = [(args.tool, args.work, stimulus, ideal_path, rms, p) for p in points]
    with Pool(os.cpu_count()) as pool:
        results = pool.map(run_point, jobs)

    with open(os.path.join(args.work, "sweep.json"), "w") as handle:
        json.dump(results, handle, indent=1)

    print("thresh_db            win beta bw   gen  papr   evm0  evm1  raw0  raw1  aclr  dropped")
    for r in sorted(results, key=lambda r: (r["papr_db"] > PAPR_TARGET_DB, max(r["evm_pct"]))):
        print(f"{','.join(f'{t:.2f}' for t in r['thresh_db']):20s} {r['window']:3d} {r['beta']:4.1f} "
              f"{r['bw_scale']:4.2f} {r['generators']:4d} {r['papr_db']:5.2f} {r['evm_pct'][0]:5.2f} "
              f"{r['evm_pct'][1]:5.2f} {r['evm_raw_pct'][0]:5.2f} {r['evm_raw_pct'][1]:5.2f} {r['aclr_db']:5.1f} "
              f"{r['dropped']}")

    eligible = [r for r in results if r["papr_db"] <= PAPR_TARGET_DB and r["aclr_db"] >= ACLR_FLOOR_DB
                and r["generators"] > 0]
    if not eligible:
        print("no point reaches the PAPR target")
        return 1
    best = min(eligible, key=lambda r: max(r["evm_pct"]))
    verdict = "meets" if max(best["evm_pct"]) <= EVM_TARGET_PCT else "misses"
    print(f"best with 8 generators: {json.dumps(best)}")
    print(f"the best point {verdict} the EVM target of {EVM_TARGET_PCT}% at PAPR <= {PAPR_TARGET_DB} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
