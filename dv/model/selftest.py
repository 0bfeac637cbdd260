#!/usr/bin/env python3
# =============================================================================
# selftest.py : runs the reference model self-tests
# =============================================================================
"""Run every test_* function of the modules in tests/ and count the results."""

import argparse
import importlib
import sys
import time
import traceback
from pathlib import Path

HERE = Path(__file__).resolve().parent


def collect(pattern):
    sys.path.insert(0, str(HERE))
    sys.path.insert(0, str(HERE / "tests"))
    tests = []
    for path in sorted((HERE / "tests").glob("test_*.py")):
        module = importlib.import_module(path.stem)
        for name in sorted(vars(module)):
            function = getattr(module, name)
            if name.startswith("test_") and callable(function):
                label = f"{path.stem}.{name}"
                if pattern in label:
                    tests.append((label, function))
    return tests


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", default="", help="run only tests whose name contains this")
    args = parser.parse_args()

    tests = collect(args.k)
    passed = 0
    failed = 0
    for label, function in tests:
        start = time.time()
        try:
            function()
        except Exception:  # pylint: disable=broad-except
            failed += 1
            print(f"FAIL {label}")
            traceback.print_exc(file=sys.stdout)
        else:
            passed += 1
            print(f"ok   {label} ({time.time() - start:.1f} s)")

    # an empty run is a failure too
    if not tests:
        failed += 1
        print("FAIL no tests found")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
