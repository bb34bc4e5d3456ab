#!/usr/bin/env python3
"""Build and run the self-checking tests listed in dv/**/tests.yaml."""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parent.parent
DEFAULT_TIMEOUT_S = 600
FAILURE_LINE = re.compile(r"test failed|\berror\b|\bfatal\b|\bassertion\b", re.IGNORECASE)
KNOWN_ISSUES = "doc/known_issues.rst"


def simulator_wrapper():
    """The wrapper script named by the Makefile, or by RB_SIM_WRAPPER."""
    wrapper = os.environ.get("RB_SIM_WRAPPER")
    if not wrapper:
        result = subprocess.run(
            ["make", "--no-print-directory", "-s", "-C", str(ROOT), "print-sim-wrapper"],
            capture_output=True,
            text=True,
            check=False,
        )
        wrapper = result.stdout.strip()
        if result.returncode != 0 or not wrapper:
            sys.exit("run_tests: the Makefile names no simulator wrapper (make print-sim-wrapper)")
    path = Path(wrapper)
    if not path.is_absolute():
        path = ROOT / path
    if not path.is_file():
        sys.exit(f"run_tests: simulator wrapper {path} does not exist")
    return path


def load_tests():
    tests = []
    names = set()
    for list_path in sorted(ROOT.glob("dv/**/tests.yaml")):
        entries = yaml.safe_load(list_path.read_text()) or []
        if not isinstance(entries, list):
            sys.exit(f"run_tests: {list_path.relative_to(ROOT)} is not a list of tests")
        for entry in entries:
            needed = ("name", "files", "top", "seed") if "top" in entry else ("name", "gen")
            missing = [key for key in needed if key not in entry]
            if missing:
                sys.exit(f"run_tests: {list_path.relative_to(ROOT)}: entry {entry} lacks {missing}")
            if entry["name"] in names:
                sys.exit(f"run_tests: test {entry['name']} is listed twice")
            names.add(entry["name"])
            entry.setdefault("plusargs", [])
            entry.setdefault("timeout_s", DEFAULT_TIMEOUT_S)
            entry["list"] = str(list_path.relative_to(ROOT))
            tests.append(entry)
    return tests


def judge_log(log_text):
    """Reason for failure found in the log, or None."""
    lines = log_text.splitlines()
    for line in lines:
        if FAILURE_LINE.search(line):
            return line.strip()
    if not any(line.strip() == "TEST PASSED" for line in lines):
        return "no TEST PASSED line"
    return None


def run_bounded(command, seconds, **options):
    """Run a command in its own process group and kill the whole group on a time-out."""
    process = subprocess.Popen(command, start_new_session=True, **options)
    try:
        return process.wait(timeout=seconds)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        raise


def run_test(test, wrapper):
    build_dir = ROOT / "build" / "test" / test["name"]
    if build_dir.exists():
        shutil.rmtree(build_dir)
    build_dir.mkdir(parents=True)
    log_path = build_dir / "sim.log"
    start = time.monotonic()
    environment = dict(os.environ, RB_ROOT=str(ROOT))
    status, reason = "FAIL", ""

    try:
        with log_path.open("w") as log:
            if test.get("gen"):
                generated = run_bounded(
                    test["gen"],
                    test["timeout_s"],
                    shell=True,
                    cwd=build_dir,
                    env=environment,
                    stdout=log,
                    stderr=subprocess.STDOUT,
                )
                if generated != 0:
                    raise RuntimeError(f"generator exited {generated}")
            remaining = test["timeout_s"] - (time.monotonic() - start)
            if remaining <= 0:
                raise subprocess.TimeoutExpired(test["gen"], test["timeout_s"])
            if not test.get("top"):
                # a test with no top is its gen command alone, judged by its exit code
                seconds = time.monotonic() - start
                status = "PASS"
                (build_dir / "result.json").write_text(
                    json.dumps({"name": test["name"], "status": status, "reason": "", "seconds": seconds})
                )
                return status, "", seconds
            lists = ",".join(str(ROOT / name) for name in test["files"])
            command = [str(wrapper), str(build_dir), lists, test["top"], str(test["seed"])]
            command += [str(argument) for argument in test["plusargs"]]
            log.write("command: " + " ".join(command) + "\n")
            log.flush()
            simulated = run_bounded(
                command,
                remaining,
                cwd=build_dir,
                env=environment,
                stdout=log,
                stderr=subprocess.STDOUT,
            )
        log_text = log_path.read_text(errors="replace")
        if simulated == 2:
            status, reason = "BUILD", "the design did not build"
        elif simulated != 0:
            reason = f"simulator exited {simulated}"
            found = judge_log(log_text)
            if found:
                reason += f": {found}"
        else:
            found = judge_log(log_text)
            if found:
                reason = found
            else:
                status = "PASS"
    except subprocess.TimeoutExpired:
        status, reason = "TIMEOUT", f"wall clock over {test['timeout_s']} s"
    except (OSError, RuntimeError) as problem:
        reason = str(problem)

    seconds = time.monotonic() - start
    (build_dir / "result.json").write_text(
        json.dumps({"name": test["name"], "status": status, "reason": reason, "seconds": seconds})
    )
    return status, reason, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", dest="pattern", help="run only tests whose name matches this regex")
    parser.add_argument("-j", dest="jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--list", action="store_true", help="list the selected tests and stop")
    arguments = parser.parse_args()

    tests = load_tests()
    if arguments.pattern:
        tests = [test for test in tests if re.search(arguments.pattern, test["name"])]

    if arguments.list:
        for test in tests:
            note = f"  (xfail: {test['xfail']})" if test.get("xfail") else ""
            print(f"{test['name']}  [{test['list']}]{note}")
        return 0

    if not tests:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1

    # longest limits first, so the long tests do not start last and set the wall time
    tests.sort(key=lambda test: -test["timeout_s"])

    wrapper = simulator_wrapper()
    passed = failed = expected_failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, arguments.jobs)) as pool:
        futures = {pool.submit(run_test, test, wrapper): test for test in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            status, reason, seconds = future.result()
            if test.get("xfail"):
                if status == "PASS":
                    label = "XPASS"
                    passed += 1
                else:
                    label = "XFAIL"
                    expected_failures += 1
            elif status == "PASS":
                label = "PASS"
                passed += 1
            else:
                label = "FAIL"
                failed += 1
            detail = f"  {status.lower()}: {reason}" if reason else ""
            print(f"{label:5} {test['name']} {seconds:.1f}s{detail}", flush=True)

    if expected_failures:
        print(f"expected failures: {expected_failures} (see {KNOWN_ISSUES})")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
