#!/usr/bin/env python3
"""Draws and runs the one-line RTL mutants.

draw: picks lines once with shuf (fixed random source) and writes dv/mutants/table.tsv.
run:  applies each selected mutant to a copy of the tree and runs the unit's test against it, or,
      for a row with a proof, checks the copy against the tree with eqy. A mutant that does not
      build or whose line is gone is reported, never counted as killed or proved.
check: lists the rows whose old text is not at their line (--fix writes the line of a moved one).
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "proof", "focus"]

UNITS = ["sq_csr", "sq_jobq", "sq_dma", "sq_hbuf", "sq_array", "sq_sched", "sq_cvt", "sq_gj",
         "sq_fpu", "sq_post"]

# the fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r"\+ 1\b(?!')", "+ 2"),
    (r"- 1\b(?!')", "- 2"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'1\b", "'0"),
    (r"!\s*(?=[a-z(])", ""),
    (r"~(?=[a-z(])", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|credit|count|busy|idle|pending|start|done|last|term|abort|grant|"
    r"enable|full|empty|head|tail|ptr|issue|retire|tag|epoch")

# tests that catch a unit's mutants: the unit's own testbench, or the top-level suite for the
# array and the scheduler, whose own testbench takes several minutes
UNIT_TEST = {
    "sq_fpu": "fpu",
    "sq_gj": "gj",
    "sq_dma": "dma",
    "sq_hbuf": "dma",
    "sq_csr": "jobq",
    "sq_jobq": "jobq",
    "sq_array": "tb",
    "sq_sched": "tb",
    "sq_cvt": "cvt",
    "sq_post": "post",
}

TB_BUILD = ("{ make -s -C dv/tb BUILD=$PWD/build/tb || "
            "{ echo 'build failed: top-level testbench'; false; }; }")

TEST_CMD = {
    "fpu": "FPU_BUILD_DIR=$PWD/build/fpu bash dv/fpu/run.sh",
    "gj": "bash dv/gj/run.sh --build $PWD/build/gj",
    "dma": "BUILD=$PWD/build SEEDS=\"1 2\" bash dv/dma/run.sh",
    "jobq": "BUILD=$PWD/build bash dv/jobq/run.sh",
    "cvt": "BUILD=$PWD/build bash dv/cvt/run.sh",
    "post": "BUILD=$PWD/build bash dv/post/run.sh",
    "tb": "%s && BUILD=$PWD/build/tb bash dv/tb/run.sh ci" % TB_BUILD,
    "sched_rate": "JOBS=2 bash dv/array/run.sh --build $PWD/build/array --only tb_sched_rate",
}

# the same suites restricted to named tests, for the focus column
FOCUS_CMD = {
    "tb": "%s && BUILD=$PWD/build/tb bash dv/tb/run.sh {tests}" % TB_BUILD,
}

# rough run times of a row on two cores, with the tree's builds in the compiler cache, to start the
# longest rows first
TEST_SECONDS = {"tb": 300, "post": 100, "cvt": 80, "dma": 60, "gj": 45, "fpu": 40, "jobq": 30,
                "sched_rate": 20}
PROOF_SECONDS = 80
FOCUS_SECONDS = 75

# every run script prints this at the start of a line when a testbench does not build
BUILD_FAILED = re.compile(r"^build failed", re.M)


# the shared queue counts under sq_cvt, whose testbench runs six of its ten instances
SHARED = {"sq_fifo": "sq_cvt"}


def unit_of(path):
    base = os.path.basename(path)[:-3]
    if base in SHARED:
        return SHARED[base]
    for unit in sorted(UNITS, key=len, reverse=True):
        if base == unit or base.startswith(unit + "_"):
            return unit
    if base.startswith("sq_fp_"):
        return "sq_fpu"
    return None


def candidate_lines():
    found = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not name.endswith(".sv") or name.endswith("_pkg.sv") or "seed" in name:
            continue
        unit = unit_of(name)
        if unit is None:
            continue
        with open(os.path.join(ROOT, "rtl", name)) as handle:
            lines = handle.read().split("\n")
        in_assert = False
        for number, text in enumerate(lines, 1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_assert = True
            if stripped.startswith("`endif"):
                in_assert = False
            if in_assert or not stripped or stripped.startswith("//"):
                continue
            if re.match(r"(input|output|logic|localparam|parameter|typedef|module|import)\b",
                        stripped):
                continue
            if mutate(text) is None:
                continue
            kind = "control" if CONTROL_WORDS.search(stripped) else "datapath"
            found.append((unit, "rtl/" + name, number, kind, text))
    return found


def mutate(text):
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def shuf(items, seed):
    source = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    result = subprocess.run(["shuf", "--random-source=" + source],
                            input="\n".join(str(index) for index in range(len(items))) + "\n",
                            capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def draw(args):
    rows = read_table()
    if rows and not args.add:
        sys.exit("mutants: the table exists; later draws only add rows (use --add)")
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [item for item in candidate_lines() if (item[1], str(item[2])) not in taken]
    picked = []
    for kind in ("control", "datapath"):
        for unit, path, number, _, text in shuf([p for p in pool if p[3] == kind], args.seed + kind):
            if len([p for p in picked if p[3] == kind]) >= args.count // 2:
                break
            # at most four per unit and kind, so the draw spreads across the units
            if len([p for p in picked if p[0] == unit and p[3] == kind]) >= 4:
                continue
            picked.append((unit, path, number, kind, text))
    start = max([int(row["id"][1:]) for row in rows], default=0) + 1
    for offset, (unit, path, number, kind, text) in enumerate(picked):
        rows.append({
            "id": "M%02d" % (start + offset),
            "unit": unit,
            "file": path,
            "line": str(number),
            "kind": kind,
            "old": text.strip(),
            "new": mutate(text).strip(),
            "test": UNIT_TEST[unit],
            "proof": "",
            "focus": "",
        })
    write_table(rows)
    print("mutants: %d rows in %s" % (len(rows), os.path.relpath(TABLE, ROOT)))


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of rtl/, never to the product\n")
        handle.write("\t".join(FIELDS) + "\n")
        for row in rows:
            handle.write("\t".join(row.get(field) or "" for field in FIELDS).rstrip("\t") + "\n")


def source_lines(row):
    path = os.path.join(ROOT, row["file"])
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return handle.read().split("\n")


def locate(row, lines):
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def apply(row, rtl_copy):
    path = os.path.join(rtl_copy, os.path.basename(row["file"]))
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = locate(row, lines)
    if index is None:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    ignore = shutil.ignore_patterns("build", ".git", "__pycache__")
    shutil.copytree(ROOT, work, ignore=ignore)


def builds(work):
    result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                             "--top-module", "sq_top", "-f", "rtl/sq_top.f"],
                            cwd=work, capture_output=True, text=True)
    return result.returncode == 0


# sessions of the tests and proofs in flight
RUNNING = set()


def run_logged(command, work, log, timeout, **options):
    # the command runs in its own session, so a time-out also stops the simulators and solvers
    # it started
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True, **options)
        RUNNING.add(process.pid)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            kill_session(process.pid)
            process.wait()
            return None
        finally:
            RUNNING.discard(process.pid)


def kill_session(session):
    # eqy starts make in a process group of its own, so the whole session is stopped
    for entry in os.listdir("/proc"):
        if entry.isdigit():
            try:
                if os.getsid(int(entry)) == session:
                    os.kill(int(entry), signal.SIGKILL)
            except (ProcessLookupError, PermissionError):
                pass


def stop_running(number, frame):
    for session in list(RUNNING):
        kill_session(session)
    sys.exit("mutants: stopped by signal %d" % number)


def eqy_script(top, options, tree):
    with open(os.path.join(ROOT, "rtl", "sq_top.f")) as handle:
        files = [os.path.join(tree, line.strip()) for line in handle if line.strip()]
    # every module below the top is unchanged on both sides, so its instances are kept as black
    # boxes and become matched cut points
    below = [os.path.basename(name)[:-3] for name in files
             if not name.endswith("_pkg.sv") and os.path.basename(name)[:-3] != top]
    # memory_map leaves slang's implicit memories undriven, so every unpacked array stays in flops
    return "\n".join([
        "read_slang --no-implicit-memories -D SYNTHESIS %s %s --top %s %s" % (
            " ".join(options), " ".join("--blackboxed-module " + name for name in below), top,
            " ".join(files)),
        "prep -top %s" % top,
        "memory_map",
        "opt_clean",
    ])


def prove(row, work, timeout, jobs):
    # proof column: the module that holds the line, then its parameters as NAME=VALUE
    top, *params = row["proof"].split()
    options = ["-G " + param for param in params]
    config = os.path.join(work, "proof.eqy")
    with open(config, "w") as handle:
        # slang rejects a constant index past the end of an array, which the language allows (a
        # read gives X, a write is dropped), so the error is demoted for the mutant only
        handle.write("[gold]\n%s\n\n[gate]\n%s\n\n" % (
            eqy_script(top, options, ROOT),
            eqy_script(top, options + ["-Wno-error=index-oob"], work)))
        handle.write("[collect *]\njoin *\n\n")
        handle.write("[strategy sby]\nuse sby\ndepth 5\nengine smtbmc yices\ntimeout 300\n")
    log = os.path.join(work, "proof.log")
    if shutil.which("eqy") is None:
        return "proof did not run (no eqy)"
    code = run_logged(["eqy", "-f", "-j", str(jobs), "-d", os.path.join(work, "proof"), config],
                      work, log, timeout, env=dict(os.environ, TMPDIR="/tmp"))
    if code is None:
        return "proof time-out"
    with open(log, errors="replace") as handle:
        text = handle.read()
    if code == 0 and re.search(r"^EQY .*DONE \(PASS, rc=0\)$", text, re.M):
        return "proved equivalent"
    if re.search(r"^EQY .*Failed to prove equivalence", text, re.M):
        return "proof failed"
    return "proof did not run (see %s)" % os.path.relpath(log, ROOT)


def run_test(command, work, name, timeout):
    log = os.path.join(work, name)
    code = run_logged(command, work, log, timeout, shell=True)
    if code is None:
        return "time-out"
    with open(log, errors="replace") as handle:
        text = handle.read()
    if code == 0:
        return "SURVIVED"
    # only a failing check of a simulation that ran is a kill, never a failed testbench build
    if BUILD_FAILED.search(text):
        return "no verdict (testbench did not build)"
    closing = re.findall(r"^(\d+) passed, (\d+) failed", text, re.M)
    ran = any(int(failed) > 0 for _, failed in closing)
    stopped = re.search(r"Assertion failed|Verilog \$stop|\$fatal|watchdog|^FAIL|MISMATCH|mismatch", text, re.M)
    return "killed" if ran or stopped else "no verdict (testbench did not run)"


def run_timed(row, timeout, proof_jobs):
    start = time.time()
    verdict = run_one(row, timeout, proof_jobs)
    return verdict, time.time() - start


def run_one(row, timeout, proof_jobs):
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    copy_tree(work)
    if not apply(row, os.path.join(work, "rtl")):
        return "line gone"
    if not builds(work):
        return "does not build"
    if row.get("proof"):
        return prove(row, work, timeout, proof_jobs)
    # the focus tests killed this mutant in an earlier full run; any other outcome of theirs falls
    # back to the whole suite, so the focus can save time but never change a verdict
    focus = (row.get("focus") or "").split()
    if focus and row["test"] in FOCUS_CMD:
        command = FOCUS_CMD[row["test"]].replace("{tests}", " ".join(focus))
        if run_test(command, work, "focus.log", timeout) == "killed":
            return "killed"
    return run_test(TEST_CMD[row["test"]], work, "test.log", timeout)


def expected_seconds(row):
    if row.get("proof"):
        return PROOF_SECONDS
    if row.get("focus") and row["test"] in FOCUS_CMD:
        return FOCUS_SECONDS
    return TEST_SECONDS[row["test"]]


def known_survivors():
    known = {}
    with open(os.path.join(ROOT, "dv", "tests", "known_issues.txt")) as handle:
        for line in handle:
            if line.startswith("mutants:"):
                name, _, reason = line.strip().partition(" ")
                known[name.split(":", 1)[1]] = reason
    return known


def run(args):
    # a row whose test was replaced by a narrower one still runs with its unit's suite
    rows = [row for row in read_table()
            if row["test"] in args.tests or UNIT_TEST[row["unit"]] in args.tests]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("mutants: no rows selected")
    # the longest rows start first, so that the pool does not end on one of them
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        futures = {row["id"]: pool.submit(run_timed, row, args.timeout, args.proof_jobs)
                   for row in sorted(rows, key=expected_seconds, reverse=True)}
    known = known_survivors()
    failed = listed = 0
    for row in rows:
        verdict, seconds = futures[row["id"]].result()
        note = ""
        settled = verdict in ("killed", "proved equivalent")
        if not settled and row["id"] in known:
            note = "  (known issue: %s)" % known[row["id"]]
            listed += 1
        elif not settled:
            failed += 1
        print("%s %-8s %-28s %4.0f s  %s%s" % (row["id"], row["unit"],
                                              "%s:%s" % (row["file"], row["line"]), seconds,
                                              verdict, note))
    moved = []
    for row in rows:
        index = locate(row, source_lines(row))
        if index is not None and str(index + 1) != row["line"]:
            moved.append("%s to %d" % (row["id"], index + 1))
    if moved:
        print("statements moved (scripts/mutants.py check --fix): %s" % ", ".join(moved))
    print("%d surviving mutants listed as known issues" % listed)
    print("%d passed, %d failed" % (len(rows) - failed - listed, failed))
    sys.exit(1 if failed else 0)


def check(args):
    # a row whose statement only moved gets its new line with --fix; old and new text never change
    rows = read_table()
    stale = 0
    for row in rows:
        lines = source_lines(row)
        index = locate(row, lines)
        if index is None:
            count = sum(text.strip() == row["old"] for text in lines)
            state = "line gone" if count == 0 else "old text on %d lines, none at line %s" % (
                count, row["line"])
            stale += 1
        elif str(index + 1) == row["line"]:
            continue
        elif args.fix:
            state = "moved from line %s, fixed" % row["line"]
            row["line"] = str(index + 1)
        else:
            state = "moved to line %d" % (index + 1)
            stale += 1
        print("%s %s:%s %s" % (row["id"], row["file"], row["line"], state))
    if args.fix:
        write_table(rows)
    print("mutants: %d of %d rows not at their line" % (stale, len(rows)))
    sys.exit(1 if stale else 0)


def main():
    signal.signal(signal.SIGINT, stop_running)
    signal.signal(signal.SIGTERM, stop_running)
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", default="suqian-mimo")
    p_draw.add_argument("--add", action="store_true")
    p_draw.set_defaults(func=draw)
    p_run = sub.add_parser("run")
    p_run.add_argument("--tests", nargs="+", default=list(TEST_CMD))
    p_run.add_argument("--ids", nargs="*")
    p_run.add_argument("--timeout", type=int, default=900)
    p_run.add_argument("--parallel", type=int, default=4)
    p_run.add_argument("--proof-jobs", type=int, default=2)
    p_run.set_defaults(func=run)
    p_check = sub.add_parser("check")
    p_check.add_argument("--fix", action="store_true")
    p_check.set_defaults(func=check)
    args = parser.parse_args()
    args.func(args)


if __name__ == "__main__":
    main()
