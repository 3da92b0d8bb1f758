#!/usr/bin/env python3
"""Run the testbench once per line of the test lists, in parallel."""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time


def read_runs(paths, mp_binary=None):
    runs = []
    seen = set()
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            for number, raw in enumerate(handle, 1):
                line = raw.split("#", 1)[0].strip()
                if not line:
                    continue
                fields = line.split()
                binary = None
                kind = "tb"
                if fields[0] == "mp":
                    # two-LSU testbench: mp NAME SEED [plusargs]
                    if len(fields) < 3:
                        sys.exit(f"{path}:{number}: expected 'mp name seed [plusargs]'")
                    if not mp_binary:
                        sys.exit(f"{path}:{number}: an mp run needs --mp-binary")
                    binary = mp_binary
                    kind = "mp"
                    fields = ["mp_" + fields[1]] + fields[2:]
                elif fields[0] == "unit":
                    # unit testbench: unit NAME BINARY SEED
                    if len(fields) != 4 or not fields[3].isdigit():
                        sys.exit(f"{path}:{number}: expected 'unit name binary seed'")
                    binary = fields[2]
                    kind = "unit"
                    fields = ["unit_" + fields[1], fields[3]]
                if len(fields) < 2 or not fields[1].isdigit():
                    sys.exit(f"{path}:{number}: expected 'name seed [plusargs]'")
                name, seed, plusargs = fields[0], fields[1], fields[2:]
                run_id = f"{name}.{seed}"
                for arg in plusargs:
                    match = re.match(r"\+(profile|trace|litmus|harts)=(.*)", arg)
                    if match:
                        run_id += "." + os.path.splitext(os.path.basename(match.group(2)))[0]
                if run_id in seen:
                    sys.exit(f"{path}:{number}: run {run_id} listed twice")
                seen.add(run_id)
                runs.append((run_id, name, seed, plusargs, binary, kind))
    return runs


KNOWN_KINDS = ("run", "feature", "target")
KNOWN_RUN = re.compile(r"run\s+(\S+)\s+/((?:[^/\\]|\\.)+)/\s+(\S.*)")


def read_known(path):
    """Runs that may fail, each with the failure it must show, from the known-issues list."""
    known = {}
    if not path:
        return known
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split(None, 2)
            if len(fields) < 3 or fields[0] not in KNOWN_KINDS:
                sys.exit(f"{path}:{number}: expected 'run|feature|target NAME reason'")
            if fields[0] != "run":
                continue
            match = KNOWN_RUN.fullmatch(line)
            if not match:
                sys.exit(f"{path}:{number}: expected 'run NAME /FAILURE/ reason'")
            try:
                expected = re.compile(match.group(2))
            except re.error as error:
                sys.exit(f"{path}:{number}: bad failure pattern: {error}")
            known[match.group(1)] = (expected, match.group(3))
    return known


def run_one(binary, logs, timeout, run, coverage=None):
    run_id, name, seed, plusargs, run_binary, kind = run
    unit_binary = run_binary if kind == "unit" else None
    if unit_binary:
        command = [unit_binary, f"+seed={seed}"] + plusargs
    elif kind == "mp":
        command = [run_binary, f"+test={name[len('mp_'):]}", f"+seed={seed}"] + plusargs
    else:
        command = [binary, f"+test={name}", f"+seed={seed}"] + plusargs
    if coverage and kind == "tb":
        command.append(f"+verilator+coverage+file+{os.path.join(coverage, run_id + '.dat')}")
    log_path = os.path.join(logs, run_id + ".log")
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
            timed_out = True
    seconds = time.monotonic() - start
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    if unit_binary:
        # a unit testbench closes with its own count of checks
        counts = re.findall(r"^([0-9]+) passed, ([0-9]+) failed$", text, re.MULTILINE)
        if counts and int(counts[-1][0]) > 0 and int(counts[-1][1]) == 0:
            passed_line = counts[-1]
        else:
            passed_line = None
    else:
        test = name[len("mp_"):] if kind == "mp" else name
        passed_line = re.search(rf"^TEST PASSED {re.escape(test)}$", text, re.MULTILINE)
    failed_line = re.search(r"^TEST FAILED .*$", text, re.MULTILINE)
    measures = re.findall(r"^(?:MEASURE|LITMUS) .*$", text, re.MULTILINE)
    missed = [line for line in measures if line.startswith("MEASURE ") and line.endswith(" MISSED")]
    if timed_out:
        reason = f"timed out after {timeout:.0f} s"
    elif failed_line:
        reason = failed_line.group(0)
    elif code != 0:
        errors = [line.strip() for line in text.splitlines() if "%Error" in line or "%Fatal" in line]
        last = errors[:1] or [line for line in text.splitlines() if line.strip()][-1:]
        reason = f"exit status {code}" + (f": {last[0]}" if last else "")
    elif not passed_line:
        reason = "no closing count of checks" if unit_binary else "no TEST PASSED line"
    elif missed:
        reason = f"target missed: {missed[0]}"
    else:
        reason = ""
    return run_id, reason == "", reason, seconds, measures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("lists", nargs="+", help="test list files")
    parser.add_argument("--binary", required=True, help="simulator binary")
    parser.add_argument("--mp-binary", help="two-LSU simulator binary, for mp runs")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=300.0, help="seconds per run")
    parser.add_argument("--known", help="known issues list")
    parser.add_argument("--logs", default="build/tb/logs", help="folder for run logs")
    parser.add_argument("--only", help="run only the ids matching this regular expression")
    parser.add_argument("--coverage", help="folder for the coverage data of the top-level runs")
    # the two-LSU binary and its list follow the other lists
    args = parser.parse_intermixed_args()

    for path in (args.binary, args.mp_binary):
        if path and not os.access(path, os.X_OK):
            sys.exit(f"simulator binary {path} not found")
    runs = read_runs(args.lists, args.mp_binary)
    if args.only:
        runs = [run for run in runs if re.search(args.only, run[0])]
    if not runs:
        sys.exit("no test to run")
    known = read_known(args.known)
    os.makedirs(args.logs, exist_ok=True)
    if args.coverage:
        os.makedirs(args.coverage, exist_ok=True)

    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, args.binary, args.logs, args.timeout, run, args.coverage)
                   for run in runs]
        for future in concurrent.futures.as_completed(futures):
            run_id, ok, reason, seconds, measures = future.result()
            listed = known.get(run_id, known.get(run_id.split(".")[0]))
            for measure in measures:
                print(f"  {run_id}: {measure}")
            if ok and listed is not None:
                passed += 1
                print(f"PASS   {run_id} ({seconds:.1f} s), listed as known: remove it from the list")
            elif ok:
                passed += 1
                print(f"PASS   {run_id} ({seconds:.1f} s)")
            elif listed is not None and listed[0].fullmatch(reason):
                known_failed += 1
                print(f"KNOWN  {run_id} ({seconds:.1f} s): {reason} [{listed[1]}]")
            elif listed is not None:
                failed += 1
                print(f"FAIL   {run_id} ({seconds:.1f} s): {reason}, listed as known with the failure "
                      f"/{listed[0].pattern}/")
            else:
                failed += 1
                print(f"FAIL   {run_id} ({seconds:.1f} s): {reason}")
            sys.stdout.flush()

    if known_failed:
        print(f"{known_failed} known failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
