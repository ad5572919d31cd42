import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    args = parser.parse_args()
    build = Path(args.build).resolve()
    env = dict(os.environ, SQ_MODEL_LIB=str(build / "libsq_model.so"))

    suites = [
        ("jobs", [str(build / "test_jobs")]),
        ("downlink jobs", [str(build / "test_dl_jobs")]),
        ("binary32", [sys.executable, str(HERE / "test_fp.py")]),
        ("gauss-jordan", [sys.executable, str(HERE / "test_gj.py")]),
        ("numerics", [sys.executable, str(HERE / "test_numerics.py")]),
        ("group rendering", [sys.executable, str(HERE / "test_group.py")]),
        ("downlink", [sys.executable, str(HERE / "test_dl.py")]),
        ("SINR accuracy", [sys.executable, str(HERE.parents[1] / "scripts" / "sinr_accuracy.py")]),
        ("committed cases", [sys.executable, str(HERE.parents[1] / "scripts" / "gen_cases.py"), "--check"]),
    ]
    passed = failed = 0
    for name, command in suites:
        start = time.time()
        try:
            result = subprocess.run(command, env=env, capture_output=True, text=True)
            stdout, output, code = result.stdout, result.stdout + result.stderr, result.returncode
        except OSError as error:
            stdout, output, code = "", str(error) + "\n", -1
        sys.stdout.write(output)
        match = re.search(r"(\d+) passed, (\d+) failed\s*$", stdout)
        if match is None or (code != 0) != (int(match.group(2)) > 0):
            # a suite that crashed or printed no closing line counts as one failure
            print(f"FAIL suite {name} exited with {code} and no valid closing line")
            failed += 1
            continue
        passed += int(match.group(1))
        failed += int(match.group(2))
        print(f"-- {name}: {match.group(1)} passed, {match.group(2)} failed ({time.time() - start:.1f} s)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
