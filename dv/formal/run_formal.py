#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess

TIME_LIMIT = 600
HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]

DPD_SOURCES = [
    "rtl/pkg/crb_pkg.sv",
    "rtl/pkg/crb_adapt_pkg.sv",
    "rtl/dpd/crb_dpd_pkg.sv",
    "rtl/dpd/crb_dpd_mag.sv",
    "rtl/dpd/crb_dpd_sum.sv",
    "rtl/common/crb_ram_1rw.sv",
    "rtl/common/crb_ram_1rw_array.sv",
    "rtl/dpd/crb_dpd_branch.sv",
    "rtl/dpd/crb_dpd_actuator.sv",
]

OWN_SOURCES = [
    "rtl/pkg/crb_pkg.sv",
    "rtl/pkg/crb_adapt_pkg.sv",
    "rtl/ctrl/crb_ctrl_pkg.sv",
    "rtl/adapt/seq/crb_seq_pkg.sv",
    "rtl/adapt/seq/crb_adapt_own.sv",
    "rtl/adapt/seq/crb_adapt_seq.sv",
    "rtl/adapt/seq/crb_lut_synth_conv.sv",
    "rtl/adapt/seq/crb_lut_synth_step.sv",
    "rtl/adapt/seq/crb_lut_synth.sv",
]

AXI_SOURCES = [
    "rtl/pkg/crb_pkg.sv",
    "rtl/pkg/crb_adapt_pkg.sv",
    "rtl/ctrl/crb_ctrl_pkg.sv",
    "rtl/ctrl/crb_axi_mem.sv",
]

BAND_SOURCES = [
    "rtl/pkg/crb_pkg.sv",
    "rtl/dpd/crb_band_coef_pkg.sv",
    "rtl/dpd/crb_band_pkg.sv",
    "rtl/dpd/crb_band_rail.sv",
    "rtl/dpd/crb_band_split.sv",
]

# each proof: sby tasks that must pass, deliberate test bugs that must make a task fail, and the
# simulation twin; a mutant is (rtl file, old text, new text, task)
PROOFS = {
    "dpd_bank": {
        "sby": "dpd_bank.sby",
        "tasks": ["one_prove", "two_prove", "two_cover"],
        "mutants": {
            "mutant_swap_without_sym": (
                "rtl/dpd/crb_dpd_actuator.sv",
                "assign swap_decide = pending_r && !swap_r && mark_r[DECIDE_STAGE].sym && !i_flush",
                "assign swap_decide = pending_r && !swap_r && !i_flush",
                "two_prove"),
            "mutant_write_while_pending": (
                "rtl/dpd/crb_dpd_actuator.sv",
                "|| (i_mem_req.write && pending_r) || i_lut_own;",
                "|| i_lut_own;",
                "two_prove"),
            "mutant_request_beats_withdrawal": (
                "rtl/dpd/crb_dpd_actuator.sv",
                "end else if (i_swap_withdraw) begin",
                "end else if (i_swap_withdraw && !i_swap_req) begin",
                "two_prove"),
        },
        "sim": DPD_SOURCES + ["dv/formal/dpd_bank/crb_dpd_bank_props.sv",
                              "dv/formal/dpd_bank/crb_dpd_bank_props_tb.sv"],
        "sim_top": "crb_dpd_bank_props_tb",
    },
    "adapt_own": {
        "sby": "adapt_own.sby",
        "tasks": ["own_prove", "own_cover", "synth_prove"],
        "mutants": {
            "mutant_request_not_withdrawn": (
                "rtl/adapt/seq/crb_adapt_own.sv",
                "assign withdraw_nxt = (outstanding_r || i_swap_req) && !i_swap_done",
                "assign withdraw_nxt = outstanding_r && !i_swap_done",
                "own_prove"),
            "mutant_release_skipped": (
                "rtl/adapt/seq/crb_adapt_own.sv",
                "OWN_HELD: if (!i_hold) state_r <= OWN_RELEASE;",
                "OWN_HELD: if (!i_hold) state_r <= OWN_NONE;",
                "own_prove"),
            "mutant_abort_on_flush_only": (
                "rtl/adapt/seq/crb_adapt_seq.sv",
                "abort = i_chain_flush[c] || (!capture_only_r && !i_held[c]);",
                "abort = i_chain_flush[c];",
                "own_prove"),
            "mutant_synth_write_when_idle": (
                "rtl/adapt/seq/crb_lut_synth.sv",
                "assign word_out = word_valid_r && (state_r != SYNTH_IDLE);",
                "assign word_out = word_valid_r;",
                "synth_prove"),
        },
        "sim": OWN_SOURCES[:6] + ["dv/formal/adapt_own/crb_adapt_own_props.sv",
                                  "dv/formal/adapt_own/crb_adapt_own_props_tb.sv"],
        "sim_top": "crb_adapt_own_props_tb",
        "sim_extra": {
            "sim_synth_twin": (OWN_SOURCES[:4] + OWN_SOURCES[6:]
                               + ["dv/formal/adapt_own/crb_lut_synth_props.sv",
                                  "dv/formal/adapt_own/crb_lut_synth_props_tb.sv"],
                               "crb_lut_synth_props_tb"),
        },
    },
    "band_split": {
        "sby": "band_split.sby",
        "tasks": ["two_prove", "one_prove", "two_cover"],
        "mutants": {
            "mutant_remainder_of_next_sample": (
                "rtl/dpd/crb_band_rail.sv",
                "band_a_out_r <= crb_band_real_t'(i_center_split) - band_b_r;",
                "band_a_out_r <= crb_band_real_t'(i_center_combine) - band_b_r;",
                "two_prove"),
            "mutant_round_shift_short": (
                "rtl/dpd/crb_band_rail.sv",
                "band_b_r <= crb_band_real_t'(combined >>> BAND_ROUND_SHIFT);",
                "band_b_r <= crb_band_real_t'(combined >>> (BAND_ROUND_SHIFT - 1));",
                "two_prove"),
        },
        "sim": BAND_SOURCES + ["dv/formal/band_split/crb_band_split_props.sv",
                               "dv/formal/band_split/crb_band_split_props_tb.sv"],
        "sim_top": "crb_band_split_props_tb",
    },
    "axi_mem": {
        "sby": "axi_mem.sby",
        "tasks": ["prove", "order_bmc", "cover"],
        "mutants": {
            "mutant_reads_held_off": (
                "rtl/ctrl/crb_axi_mem.sv",
                "if (i_awvalid && (!i_arvalid || !(read_older_r || write_done_r))) state_nxt = ST_AW;",
                "if (i_awvalid && (!i_arvalid || !read_older_r)) state_nxt = ST_AW;",
                "prove"),
            "mutant_bresp_dropped": (
                "rtl/ctrl/crb_axi_mem.sv",
                "if (b_handshake) state_nxt = ST_IDLE;",
                "state_nxt = ST_IDLE;",
                "prove"),
            "mutant_read_beat_skipped": (
                "rtl/ctrl/crb_axi_mem.sv",
                "if (fifo_pop) fifo_rd_r <= fifo_rd_r + 1'b1;",
                "if (fifo_pop) fifo_rd_r <= fifo_rd_r + 2'd2;",
                "order_bmc"),
        },
        "sim": AXI_SOURCES + ["dv/formal/axi_mem/crb_axi_mem_props.sv",
                              "dv/formal/axi_mem/crb_axi_mem_props_tb.sv"],
        "sim_top": "crb_axi_mem_props_tb",
    },
}


def run(command, cwd):
    try:
        result = subprocess.run(command, cwd=cwd, capture_output=True, text=True,
                                timeout=TIME_LIMIT, check=False)
    except subprocess.TimeoutExpired:
        return None, f"time-out after {TIME_LIMIT} s"
    except OSError as error:
        return None, f"cannot run {command[0]}: {error}"
    return result, (result.stdout + result.stderr)


def sby_status(output):
    match = re.search(r"DONE \((\w+), rc=\d+\)", output)
    return match.group(1) if match else None


def sby_note(result, output):
    if result is None:
        return output
    status = sby_status(output)
    failed = re.findall(r"(?:Assert failed in \S+: |Unreached cover statement at \S+: )(\S+)", output)
    note = f"sby status {status}"
    if failed:
        note += ", " + " ".join(sorted(set(failed)))
    return note


def proof(folder, sby, build, task):
    work = build / task
    result, output = run(["sby", "-f", "-d", str(work), str(folder / sby), task], folder)
    status = sby_status(output) if result else None
    return status == "PASS", sby_note(result, output)


def mutant(folder, sby, build, name, rtl, old, new, task):
    work = build / name
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    text = (ROOT / rtl).read_text()
    if text.count(old) != 1:
        return False, "mutant line not found once"
    copy = work / pathlib.Path(rtl).name
    copy.write_text(text.replace(old, new))

    # the sby file of the copy names the mutated file and every other file by its absolute path
    lines = []
    in_files = False
    for line in (folder / sby).read_text().splitlines():
        if line.startswith("["):
            in_files = line.strip() == "[files]"
        elif in_files and line.strip():
            path = (folder / line.strip()).resolve()
            line = str(copy) if path == (ROOT / rtl).resolve() else str(path)
        lines.append(line)
    (work / sby).write_text("\n".join(lines) + "\n")

    result, output = run(["sby", "-f", "-d", str(work / "run"), sby, task], work)
    status = sby_status(output) if result else None
    # only a counterexample kills the mutant, an error or a time-out does not
    return status == "FAIL", sby_note(result, output)


def simulation(build, name, sources, top):
    work = build / name
    result, output = run(["verilator", "--binary", "--timing", "--assert", "--x-initial", "unique",
                          "--x-assign", "unique", "-Wno-fatal", "-j", "2", "--top-module", top,
                          "--Mdir", str(work), "-o", "tb"] + sources, ROOT)
    if result is None or result.returncode != 0:
        return False, "build failed"
    # a failed assertion is counted instead of stopping the run, so the whole run is checked
    result, output = run([str(work / "tb"), "+verilator+rand+reset+2",
                          "+verilator+error+limit+100000"], ROOT)
    if result is None:
        return False, output
    errors = [line for line in output.splitlines() if "%Error" in line]
    passed = (result.returncode == 0 and not errors
              and re.search(r"^PASS:", output, re.M) is not None)
    if errors:
        return False, f"{len(errors)} errors, first: {errors[0].strip()}"
    lines = [line for line in output.splitlines() if line.startswith(("PASS", "FAIL"))]
    return passed, lines[0] if lines else "no output"


def known_issues(path, suite):
    issues = {}
    if not path.exists():
        return issues
    for line in path.read_text(encoding="utf-8").splitlines():
        fields = line.strip().split("|", 2)
        if len(fields) == 3 and fields[0] == "test" and fields[1].startswith(suite + ":"):
            issues[fields[1][len(suite) + 1:]] = fields[2]
    return issues


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--proof", required=True, choices=sorted(PROOFS))
    parser.add_argument("--build", required=True)
    parser.add_argument("--result-file", default=os.environ.get("RESULT_FILE", ""))
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()
    config = PROOFS[args.proof]
    folder = HERE / args.proof
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    os.environ.setdefault("TMPDIR", "/tmp")

    # every task, test bug and twin is independent, so they run side by side
    checks = [(task, proof, (folder, config["sby"], build, task)) for task in config["tasks"]]
    checks += [(name, mutant, (folder, config["sby"], build, name, rtl, old, new, task))
               for name, (rtl, old, new, task) in config["mutants"].items()]
    checks.append(("sim_twin", simulation, (build, "sim_twin", config["sim"], config["sim_top"])))
    checks += [(name, simulation, (build, name, sources, top))
               for name, (sources, top) in config.get("sim_extra", {}).items()]
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        futures = [pool.submit(check, *arguments) for _, check, arguments in checks]
        results = [(name,) + future.result() for (name, _, _), future in zip(checks, futures)]

    suite = "formal-" + args.proof.replace("_", "-")
    issues = known_issues(ROOT / args.known, suite)
    passed = 0
    failed = 0
    known = []
    for name, ok, note in results:
        if ok:
            passed += 1
            print(f"PASS {suite}:{name}: {note}")
            if name in issues:
                print(f"NOTE {suite}:{name} passes but is listed as a known issue")
        elif name in issues:
            known.append(name)
            print(f"KNOWN {suite}:{name}: {note} ({issues[name]})")
        else:
            failed += 1
            print(f"FAIL {suite}:{name}: {note}")
    line = f"{passed} passed, {failed} failed"
    if known:
        line += f" (known issues: {', '.join(known)})"
    print(line)
    if args.result_file:
        pathlib.Path(args.result_file).write_text(line + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    raise SystemExit(main())
