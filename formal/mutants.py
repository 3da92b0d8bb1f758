#!/usr/bin/env python3
"""Break one RTL line per property in a scratch copy and check that the property fails.

The bounded proof of the one property must fail on the broken copy. The random run
of the same copy is reported alongside, and a miss there is listed but not counted.
"""

import pathlib
import re
import shutil
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
RTL = HERE.parent / "rtl"

# name, proof, RTL file, line as written, broken line, property that must fail
MUTANTS = [
    ("alloc_take_stays_free", "alloc", "blsu_alloc_queue.sv",
     "free_d  = (free_q & ~taken) | release_i;",
     "free_d  = free_q | release_i;",
     "p_take_free"),
    ("alloc_pool_one_to_both", "alloc", "blsu_alloc_queue.sv",
     "share[thread] = (thread == 32'(favor_q)) ? WideW'(1) : WideW'(0);",
     "share[thread] = WideW'(1);",
     "p_take_distinct"),
    ("alloc_credit_one_needs_two", "alloc", "blsu_alloc_queue.sv",
     "credit_one_d[thread] = !mode_pending_i && (available[thread] >= WideW'(1));",
     "credit_one_d[thread] = !mode_pending_i && (available[thread] >= WideW'(2));",
     "p_reserve_one"),
    ("alloc_reserve_short_by_one", "alloc", "blsu_alloc_queue.sv",
     "? WideW'(Reserve) - WideW'(held_d[thread]) : '0;",
     "? WideW'(Reserve - 1) - WideW'(held_d[thread]) : '0;",
     "p_reserve_one"),
    ("alloc_release_not_counted", "alloc", "blsu_alloc_queue.sv",
     "held_d[thread] = held_q[thread] + taken_count[thread] - released_count[thread];",
     "held_d[thread] = held_q[thread] + taken_count[thread];",
     "p_held_count"),
    ("csb_free_on_refusal", "csb", "blsu_csb.sv",
     "if (write_done[t]) begin\n        valid_d[t][head_q[t]] = 1'b0;",
     "if (write_answer[t]) begin\n        valid_d[t][head_q[t]] = 1'b0;",
     "p_drain_oldest"),
    ("csb_strict_alternation", "csb", "blsu_pkg.sv",
     "end else begin\n      grant = request;",
     "end else begin\n      grant[~last] = request[~last];",
     "p_write_wait"),
    ("csb_head_stays", "csb", "blsu_csb.sv",
     "head_d[t] = head_q[t] + csb_idx_t'(1);",
     "head_d[t] = head_q[t];",
     "p_no_rewrite"),
    ("csb_no_seal", "csb", "blsu_csb.sv",
     "sealed_d[t][head_q[t]] = 1'b1;",
     "sealed_d[t][head_q[t]] = sealed_q[t][head_q[t]];",
     "p_no_late_merge"),
    ("csb_hold_every_line", "csb", "blsu_csb.sv",
     "assign inval_ready_o = rst_ni && !(|hold_line);",
     "assign inval_ready_o = rst_ni && !(|hold) && !(|hold_start);",
     "p_ready_other_line"),
]


SIM_RTL = {
    "alloc": ["blsu_pkg.sv", "blsu_find_first.sv", "blsu_popcount.sv", "blsu_alloc_queue.sv"],
    "csb": ["blsu_pkg.sv", "blsu_popcount.sv", "blsu_ownership.sv", "blsu_csb.sv"],
}
SIM_HARNESS = {
    "alloc": ["alloc/blsu_alloc_queue_formal.sv", "alloc/blsu_alloc_queue_sva.sv",
              "alloc/tb_blsu_alloc_queue_formal.sv"],
    "csb": ["csb/blsu_csb_formal.sv", "csb/blsu_csb_sva.sv", "csb/tb_blsu_csb_formal.sv",
            "common/blsu_formal_mode.sv"],
}


def run(build: pathlib.Path, name, proof, rtl_file, old, new, prop):
    work = build / name
    # the harness or the property module it instantiates
    sources = list((HERE / proof).glob("*_formal.sv")) + list((HERE / proof).glob("*_sva.sv"))
    if not any(re.search(rf"\b{prop} :", h.read_text()) for h in sources):
        return f"{name}: no property {prop} in the {proof} harness", False
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(RTL, work / "rtl")
    source = (work / "rtl" / rtl_file).read_text()
    if source.count(old) != 1:
        return f"{name}: line not found exactly once in {rtl_file}", False
    (work / "rtl" / rtl_file).write_text(source.replace(old, new))

    # Bounded check of the one property on the broken copy, so a failure is a real trace
    sby = (HERE / f"{proof}.sby").read_text()
    sby = sby.replace("../rtl/", f"{work}/rtl/")
    sby = re.sub(r"(?m)^(\S+/\S+\.sv) (\S+/\S+\.sv)$",
                 lambda m: f"{m.group(1)} {HERE / m.group(2)}", sby)
    sby = sby.replace("prove: mode prove", "prove: mode bmc").replace(
        "prove: depth 4", "prove: depth 16").replace("prove: depth 6", "prove: depth 16")
    sby = sby.replace(f"prep -top blsu_{proof}",
                      f"prep -top blsu_{proof}").replace(
        "\n\n[files]",
        f"\nselect -set keep n:*.{prop} n:{prop} %u\n"
        "chformal -assert -remove t:$check t:$assert %u @keep %d\n\n[files]")
    (work / "check.sby").write_text(sby)
    result = subprocess.run(
        ["timeout", "600", "sby", "-f", "-d", str(work / "run"), str(work / "check.sby"),
         "prove"], capture_output=True, text=True)
    log = result.stdout
    failed = re.search(r"Assert failed in \S+: (\S+)", log)
    if not ("DONE (FAIL" in log and failed and prop in failed.group(1)):
        status = re.search(r"DONE \((\w+)", log)
        return f"{name}: {prop} did not fail ({status.group(1) if status else 'no status'})", False
    depth = re.findall(r"Checking assertions in step (\d+)", log)
    line = f"{name}: {failed.group(1)} fails at step {depth[-1] if depth else '?'}"

    # The random run on the same copy, with the unit's own assertions left out
    sources = [str(work / "rtl" / f) for f in SIM_RTL[proof]]
    sources += [str(HERE / f) for f in SIM_HARNESS[proof]]
    top = "tb_" + pathlib.Path(SIM_HARNESS[proof][0]).stem
    build_sim = subprocess.run(
        ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
         "-Wno-style", "-DSYNTHESIS", f"-I{work / 'rtl'}", "--top-module", top,
         "-Mdir", str(work / "sim"), "-o", top] + sources,
        capture_output=True, text=True)
    if build_sim.returncode != 0:
        return f"{line}, random run not built", True
    sim = subprocess.run([str(work / "sim" / top), "+verilator+error+limit+1000000"],
                         capture_output=True, text=True)
    fired = set(re.findall(r"Assertion failed in \S*?\.(?:g_\w+\[\d+\]\.)*([sp]_\w+)",
                           sim.stdout + sim.stderr))
    wanted = {prop, "s_" + prop.removeprefix("p_")}
    if not wanted <= fired:
        return f"{line}, random run misses {' '.join(sorted(wanted - fired))}", True
    return f"{line}, random run fires {' and '.join(sorted(wanted))}", True


def main():
    build = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else HERE.parent / "build/formal")
    build = (build / "mutants").resolve()
    build.mkdir(parents=True, exist_ok=True)
    caught = 0
    for mutant in MUTANTS:
        line, ok = run(build, *mutant)
        caught += ok
        print(line, flush=True)
    print(f"{caught} of {len(MUTANTS)} broken lines caught")
    return 0 if caught == len(MUTANTS) else 1


if __name__ == "__main__":
    sys.exit(main())
