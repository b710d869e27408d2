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
import cfr_reference  # noqa: E402
import gen_cfr_pulse  # noqa: E402
import ofdm_metrics  # noqa: E402

FULL_SCALE = 32768
PAPR_TARGET_DB = 7.5
EVM_TARGET_PCT = 2.0
# cfr noise is kept 10 dB under the 48 dBc linearization target, so it adds under 0.5 dB there
ACLR_FLOOR_DB = 58.0
# levels of the trade-off between out-of-channel noise and EVM
TRADE_OFF_ACLR_DB = [55.0, 50.0, 45.0]
CENTRES_HZ = [-50.01e6, 50.01e6]
OCCUPIED_HZ = 98.28e6
CHANNEL_HZ = 100e6


def pulse_name(point):
    if point["design"] == "ls":
        return f"ls_{point['out_weight']}"
    return f"kaiser_{point['beta']}_{point['bw_scale']}"


def pulse_file(work, point):
    return os.path.join(work, f"pulse_{pulse_name(point)}.hex")


def write_pulse(work, point):
    if point["design"] == "ls":
        pulse = gen_cfr_pulse.design_least_squares(CENTRES_HZ, [OCCUPIED_HZ] * 2, CHANNEL_HZ, point["out_weight"], 0.0)
        note = (f"--bandwidth-mhz {OCCUPIED_HZ / 1e6:.2f} x2 --design ls --channel-mhz {CHANNEL_HZ / 1e6:.1f} "
                f"--out-weight {point['out_weight']} --guard-weight 0.0")
    else:
        bandwidth = OCCUPIED_HZ * point["bw_scale"]
        pulse = gen_cfr_pulse.design(CENTRES_HZ, [bandwidth] * 2, point["beta"])
        note = f"--bandwidth-mhz {bandwidth / 1e6:.4f} x2 --beta {point['beta']}"
    with open(pulse_file(work, point), "w") as handle:
        gen_cfr_pulse.write_words(handle, gen_cfr_pulse.quantize(pulse), note)


def run_point(job, interpolated=False):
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
    signal = ofdm_metrics.load_signal(out_path)
    figures = ofdm_metrics.measure(signal, np.load(ideal_path))
    if interpolated:
        figures["papr_x4_db"] = float(cfr_reference.papr_interpolated(signal))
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
    parser.add_argument("--out-weights", default="",
                        help="least-squares pulses, weight outside the channels (empty for none)")
    parser.add_argument("--first-extra-db", default="0",
                        help="raises the first stage above the descending schedule")
    parser.add_argument("--generators", default="8,0")
    parser.add_argument("--trade-off-weights", default="",
                        help="least-squares pulses for the ACLR trade-off, window 16 and 8 generators only")
    parser.add_argument("--reference", action="store_true", help="also run the ideal in-band references")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()

    os.makedirs(args.work, exist_ok=True)
    rms = FULL_SCALE * 10 ** (-args.backoff_db / 20)
    stimulus = os.path.join(args.stimulus_dir, "stimulus.bin")
    ideal_path = os.path.join(args.stimulus_dir, "ideal.npz")

    def floats(text):
        return [float(v) for v in text.split(",") if v]

    pulses = [{"design": "kaiser", "beta": beta, "bw_scale": scale}
              for beta, scale in itertools.product(floats(args.betas), floats(args.bw_scales))]
    if args.out_weights:
        pulses += [{"design": "ls", "out_weight": weight} for weight in floats(args.out_weights)]

    points = []
    for last, step, extra, window, pulse, generators in itertools.product(
            floats(args.last_db), floats(args.step_db), floats(args.first_extra_db),
            [int(v) for v in args.windows.split(",")], pulses, [int(v) for v in args.generators.split(",")]):
        points.append({"thresh_db": [round(last + 2 * step + extra, 4), round(last + step, 4), last],
                       "window": window, **pulse, "generators": generators})

    trade_off = [{"design": "ls", "out_weight": weight} for weight in floats(args.trade_off_weights)]
    for last, step, extra, pulse in itertools.product(floats(args.last_db), floats(args.step_db),
                                                      floats(args.first_extra_db), trade_off):
        point = {"thresh_db": [round(last + 2 * step + extra, 4), round(last + step, 4), last],
                 "window": 16, **pulse, "generators": 8}
        if point not in points:
            points.append(point)

    for point in points:
        if not os.path.exists(pulse_file(args.work, point)):
            write_pulse(args.work, point)

    jobs = [(args.tool, args.work, stimulus, ideal_path, rms, p) for p in points]
    with Pool(args.jobs) as pool:
        results = pool.map(run_point, jobs)

    with open(os.path.join(args.work, "sweep.json"), "w") as handle:
        json.dump(results, handle, indent=1)

    print("thresh_db            win pulse             gen  papr   evm0  evm1  raw0  raw1  aclr  dropped")
    for r in sorted(results, key=lambda r: (r["papr_db"] > PAPR_TARGET_DB, max(r["evm_pct"]))):
        print(f"{','.join(f'{t:.2f}' for t in r['thresh_db']):20s} {r['window']:3d} {pulse_name(r):17s} "
              f"{r['generators']:4d} {r['papr_db']:5.3f} {r['evm_pct'][0]:5.2f} "
              f"{r['evm_pct'][1]:5.2f} {r['evm_raw_pct'][0]:5.2f} {r['evm_raw_pct'][1]:5.2f} {r['aclr_db']:5.1f} "
              f"{r['dropped']}")

    def best_at(floor):
        eligible = [r for r in results if r["papr_db"] <= PAPR_TARGET_DB and r["aclr_db"] >= floor
                    and r["generators"] > 0]
        return min(eligible, key=lambda r: max(r["evm_pct"])) if eligible else None

    best = best_at(ACLR_FLOOR_DB)
    if best is None:
        print("no point reaches the PAPR target")
        return 1
    verdict = "meets" if max(best["evm_pct"]) <= EVM_TARGET_PCT else "misses"
    print(f"best with 8 generators: {json.dumps(best)}")
    print(f"the best point {verdict} the EVM target of {EVM_TARGET_PCT}% at PAPR <= {PAPR_TARGET_DB} dB")

    status = 0
    summary = {"aclr_floor": {}}
    print(f"peak cancellation with 8 generators at PAPR <= {PAPR_TARGET_DB} dB, best point per CFR-added ACLR floor")
    print("ACLR floor  pulse             thresh_db            win  PAPR   at 4x  EVM %          ACLR   dropped")
    for floor in [ACLR_FLOOR_DB] + TRADE_OFF_ACLR_DB:
        point = best_at(floor)
        if point is None:
            print(f"{floor:10.1f}  no point")
            status = 1
            continue
        keys = ("thresh_db", "window", "design", "beta", "bw_scale", "out_weight", "generators")
        again = run_point((args.tool, args.work, stimulus, ideal_path, rms,
                           {k: point[k] for k in keys if k in point}), interpolated=True)
        summary["aclr_floor"][str(floor)] = again
        print(f"{floor:10.1f}  {pulse_name(again):17s} {','.join(f'{t:.2f}' for t in again['thresh_db']):20s} "
              f"{again['window']:3d}  {again['papr_db']:5.3f}  {again['papr_x4_db']:5.3f}  "
              f"{again['evm_pct'][0]:5.2f} / {again['evm_pct'][1]:5.2f}  {again['aclr_db']:5.1f}  {again['dropped']}")

    if args.reference:
        reference, failed = cfr_reference.run(args.stimulus_dir, cfr_reference.SWEEP_DB, cfr_reference.SEARCH_STEPS,
                                              os.path.join(args.work, "reference.json"))
        summary["reference"] = reference
        if failed:
            status = 1
        else:
            bound = min(max(reference[key]["evm_pct"]) for key in cfr_reference.IN_BAND_KEYS)
            verdict = "above" if bound > EVM_TARGET_PCT else "at or under"
            print(f"lowest in-band reference EVM at PAPR <= {PAPR_TARGET_DB} dB: {bound:.2f}%, {verdict} the "
                  f"target of {EVM_TARGET_PCT}%")

    with open(os.path.join(args.work, "summary.json"), "w") as handle:
        json.dump(summary, handle, indent=1)
    return status


if __name__ == "__main__":
    sys.exit(main())
