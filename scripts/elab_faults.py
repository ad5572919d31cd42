#!/usr/bin/env python3
"""Runs scripts/elab.sh on planted faults and fails unless each is caught by its own message."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CASES = os.path.join(ROOT, "dv", "tests", "cases", "elab")
TABLE = os.path.join(CASES, "faults.tsv")
ELAB = os.path.join(ROOT, "scripts", "elab.sh")
SIZES = {"16": "rtl/sq_top.f", "4": "rtl/sq_top_d4.f"}


def read_table():
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))


def plant(row, tree):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        text = handle.read()
    start = 0
    if row["anchor"] != "-":
        start = text.find(row["anchor"])
        if start < 0:
            return "anchor not found"
    at = text.find(row["old"], start)
    if at < 0:
        return "text not found"
    with open(path, "w") as handle:
        handle.write(text[:at] + row["new"] + text[at + len(row["old"]):])
    return None


def run(row, size, build):
    name = row["id"] if size is None else "%s_d%s" % (row["id"], size)
    work = os.path.join(build, name)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    if row["target"] == "product":
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
        problem = plant(row, work)
        if problem:
            return name, False, problem, 0.0
        flist, top = SIZES[size], "sq_top"
    else:
        shutil.copy(os.path.join(CASES, row["file"]), work)
        flist, top = "case.f", os.path.splitext(row["file"])[0]
        with open(os.path.join(work, flist), "w") as handle:
            handle.write(row["file"] + "\n")
    log = os.path.join(work, "elab.log")
    start = time.time()
    result = subprocess.run(["bash", ELAB, flist, log, top], cwd=work, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    seconds = time.time() - start
    text = result.stdout
    if os.path.exists(log):
        with open(log, errors="replace") as handle:
            text += handle.read()
    if row["expect"] == "clean":
        ok = result.returncode == 0
        note = "clean" if ok else "elab failed on a clean case"
    else:
        # a run that was killed has no error line of its own and proves nothing
        found = re.search(re.escape(row["expect"]), text) is not None
        stopped = re.search(r"^ERROR: ", text, re.M) is not None
        ok = result.returncode != 0 and found and stopped
        if ok:
            note = "caught: " + row["expect"]
        elif result.returncode == 0:
            note = "missed: elab passed"
        elif not stopped:
            note = "stopped without an error line (exit %d)" % result.returncode
        else:
            note = "failed without the expected message"
    return name, ok, note, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "elab", "faults"))
    parser.add_argument("--sizes", default="16 4")
    parser.add_argument("--parallel", type=int, default=2)
    args = parser.parse_args()
    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    if not rows:
        sys.exit("elab_faults: no rows selected")
    jobs = []
    for row in rows:
        if row["target"] == "product":
            jobs += [(row, size) for size in args.sizes.split()]
        else:
            jobs.append((row, None))
    build = os.path.abspath(args.build)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        results = list(pool.map(lambda job: run(job[0], job[1], build), jobs))
    failed = 0
    for name, ok, note, seconds in results:
        failed += not ok
        print("%s %-8s %5.0f s  %s" % ("PASS" if ok else "FAIL", name, seconds, note))
    print("%d passed, %d failed" % (len(results) - failed, failed))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
