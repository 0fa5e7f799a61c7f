#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

DEFAULT_TIMEOUT_S = 900


def read_rows(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if text:
                rows.append((number, text))
    return rows


KNOWN_ROW = re.compile(r"(\S+)\s+(\d+)\s+/((?:\\.|[^/\\])+)/\s+(\S.*)")

# Lines that no known-issue row waives: the cycle watchdog, an exception out
# of a test, errors past the print limit, an assertion of a bound checker and
# every error of the simulator itself
NEVER_WAIVED = re.compile(r"^ERROR (watchdog ended the test|exception: |further errors not printed)"
                          r"|assertion failure\(s\) reported by the model|%(Error|Fatal)")


def read_known(path):
    known = {}
    if not path or not os.path.exists(path):
        return known
    for number, text in read_rows(path):
        row = KNOWN_ROW.fullmatch(text)
        if not row:
            sys.exit(f"{path}:{number}: expected 'test_name seed /pattern/ reason'")
        name, seed, pattern, reason = row.groups()
        try:
            known[(name, seed)] = (re.compile(pattern), reason)
        except re.error as problem:
            sys.exit(f"{path}:{number}: pattern: {problem}")
    return known


def unnamed_failure(name, seed, code, output, pattern):
    """Why a failing run is not the failure that its known-issue row names,
    or None when it is."""
    lines = [line for line in output.decode(errors="replace").splitlines() if line.strip()]
    verdict = re.fullmatch(rf"FAIL {re.escape(name)} {seed} \((\d+) errors\)", lines[-1]) if lines else None
    if code != 1 or not verdict:
        return "the run did not end on the test's own FAIL line"
    for line in lines:
        if NEVER_WAIVED.search(line) or (line.startswith("ERROR") and not pattern.search(line)):
            return f"not the known failure: {line}"
    errors = sum(line.startswith("ERROR") for line in lines)
    if int(verdict.group(1)) != errors:
        return f"{verdict.group(1)} errors counted, {errors} ERROR lines printed"
    return None


def top_tests(binary, lists, once=False, quick=False):
    tests = []
    names = set()
    for path in lists:
        for number, text in read_rows(path):
            fields = text.split()
            if len(fields) < 2 or not fields[1].isdigit():
                sys.exit(f"{path}:{number}: expected 'test_name seed'")
            name, seed = fields[0], fields[1]
            if once and name in names:
                continue
            names.add(name)
            command = [binary, "--test", name, "--seed", seed] + fields[2:]
            if quick and "--quick" not in command:
                command.append("--quick")
            tests.append((name, seed, command))
    return tests


def unit_tests(manifest):
    """One run of every unit testbench, which runs all its own tests."""
    tests = []
    if manifest:
        for _, text in read_rows(manifest):
            unit, binary, *arguments = text.split()
            tests.append((f"unit/{unit}", "0", [binary] + arguments))
    return tests


def run_one(test, log_dir, timeout_s):
    name, seed, command = test
    log_path = os.path.join(log_dir, re.sub(r"[^\w.-]", "_", f"{name}.{seed}") + ".log")
    start = time.monotonic()
    try:
        done = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              timeout=timeout_s)
        output, code = done.stdout, done.returncode
        if code < 0:
            verdict = f"crashed (signal {-code})"
        elif code != 0:
            verdict = f"exit {code}"
        elif not output.strip():
            verdict = "printed nothing"
        else:
            verdict = None
    except subprocess.TimeoutExpired as expired:
        output, code = expired.stdout or b"", None
        verdict = f"wall-clock limit of {timeout_s} s"
    except OSError as problem:
        output, code = str(problem).encode(), None
        verdict = "could not start"
    with open(log_path, "wb") as handle:
        handle.write(output)
    return name, seed, verdict, code, output, time.monotonic() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="*", help="files of 'test_name seed' lines")
    parser.add_argument("--top", required=True, help="top-level test binary")
    parser.add_argument("--units", help="manifest of 'unit binary seeds..' lines")
    parser.add_argument("--known", help="file of 'test_name seed /pattern/ reason' lines")
    parser.add_argument("--logs", default="build/tests")
    parser.add_argument("--once", action="store_true",
                        help="run each test on the first seed it is listed with")
    parser.add_argument("--quick", action="store_true",
                        help="run the shorter form of every top-level test that has one")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int,
                        default=int(os.environ.get("PMR_TEST_TIMEOUT", DEFAULT_TIMEOUT_S)))
    args = parser.parse_args()

    os.makedirs(args.logs, exist_ok=True)
    known = read_known(args.known)
    tests = unit_tests(args.units) + top_tests(args.top, args.lists, args.once, args.quick)

    passed = failed = known_failed = 0
    if not tests:
        print("FAIL  no tests found", flush=True)
        failed += 1

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = [pool.submit(run_one, test, args.logs, args.timeout) for test in tests]
        for job in concurrent.futures.as_completed(jobs):
            name, seed, verdict, code, output, seconds, log_path = job.result()
            pattern, reason = known.pop((name, seed), (None, None))
            if verdict is None:
                passed += 1
                note = "  (listed as known issue, now passes)" if reason else ""
                print(f"PASS  {name} {seed}  {seconds:.1f} s{note}", flush=True)
                continue
            problem = unnamed_failure(name, seed, code, output, pattern) if reason else None
            if reason and not problem:
                known_failed += 1
                print(f"KNOWN {name} {seed}  {verdict}, {reason}  [{log_path}]", flush=True)
                continue
            failed += 1
            print(f"FAIL  {name} {seed}  {verdict}  [{log_path}]", flush=True)
            if reason:
                print(f"      {problem}\n      known issue of this run, not waived: {reason}",
                      flush=True)

    for (name, seed) in known:
        if not args.once:
            print(f"note: known issue {name} {seed} matches no test that ran")
    if known_failed:
        print(f"{known_failed} known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
