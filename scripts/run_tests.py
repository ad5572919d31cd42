#!/usr/bin/env python3
"""Runs the test suites, prints every verdict and fails on any failure not in the known issues."""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KNOWN = os.path.join(ROOT, "dv", "tests", "known_issues.txt")

# longest first, so that they start early; the array suite builds its benches one after another
SUITES = {
    "array": "ARRAY_SIZES=16 bash dv/array/run.sh --build {build}/array",
    "tb": "make -s -C dv/tb BUILD={build}/tb && BUILD={build}/tb bash dv/tb/run.sh all",
    "post": "BUILD={build} bash dv/post/run.sh",
    "tb4": "BUILD={build}/tb4 bash dv/tb/run.sh d4",
    "array4": "ARRAY_SIZES=4 bash dv/array/run.sh --build {build}/array4",
    "cvt": "BUILD={build} bash dv/cvt/run.sh",
    "dma": "BUILD={build} bash dv/dma/run.sh",
    "sched_dl": "bash dv/array/run_sched_dl.sh --build {build}/sched_dl",
    "gj": "bash dv/gj/run.sh --build {build}/gj",
    "model": "make -s -C dv/model test BUILD={build}/model",
    "fpu": "FPU_BUILD_DIR={build}/fpu bash dv/fpu/run.sh",
    "jobq": "BUILD={build} bash dv/jobq/run.sh",
    "ram": "BUILD={build} bash dv/gate/ram_check.sh",
    "sinr": "make -s -C dv/model lib BUILD={build}/sinr_model && "
            "SQ_MODEL_LIB={build}/sinr_model/libsq_model.so python3 dv/scripts/sinr_accuracy.py --draws 1000",
}

VERDICT = re.compile(r"^(PASS|FAIL) (\S+)")
CLOSING = re.compile(r"^(\d+) passed, (\d+) failed")


def known_issues():
    known = {}
    with open(KNOWN) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("suites", nargs="*", default=list(SUITES))
    parser.add_argument("--build", default=os.path.join(ROOT, "build"))
    parser.add_argument("--parallel", type=int, default=3)
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    os.makedirs(os.path.join(build, "test"), exist_ok=True)
    known = known_issues()

    def run_suite(suite):
        log = os.path.join(build, "test", suite + ".log")
        start = time.time()
        with open(log, "w") as handle:
            code = subprocess.run(SUITES[suite].format(build=build), shell=True, cwd=ROOT,
                                  stdout=handle, stderr=subprocess.STDOUT).returncode
        return suite, code, time.time() - start, log

    for suite in args.suites:
        if suite not in SUITES:
            sys.exit("run_tests: unknown suite %s" % suite)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        runs = list(pool.map(run_suite, args.suites))

    results = []
    for suite, code, seconds, log in runs:
        with open(log, errors="replace") as handle:
            lines = handle.read().splitlines()
        cases = [(m.group(2), m.group(1) == "PASS") for m in map(VERDICT.match, lines) if m]
        closing = [m for m in map(CLOSING.match, lines) if m]
        # a suite without a closing line, or with a non-zero exit and no failing case, fails whole
        suite_ok = code == 0 and bool(closing)
        if suite in ("tb", "tb4"):
            for name, ok in cases:
                results.append((suite + ":" + name, ok))
            if not cases or (code != 0 and all(ok for _, ok in cases)):
                results.append((suite, False))
        else:
            results.append((suite, suite_ok))
        print("suite %-6s exit %d in %4.0f s, log %s" % (suite, code, seconds,
                                                          os.path.relpath(log, ROOT)))

    passed = failed = known_failed = 0
    for name, ok in results:
        if ok:
            passed += 1
            note = "  (listed as a known issue, now passes)" if name in known else ""
            print("PASS %s%s" % (name, note))
        elif name in known:
            known_failed += 1
            print("FAIL %s  (known issue: %s)" % (name, known[name]))
        else:
            failed += 1
            print("FAIL %s" % name)
    print("%d known issues failed as listed in %s" % (known_failed, os.path.relpath(KNOWN, ROOT)))
    print("%d passed, %d failed" % (passed, failed))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
