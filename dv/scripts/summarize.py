#!/usr/bin/env python3
"""Summarize test results: one line per test and a closing count."""

import sys
from pathlib import Path


def main() -> int:
    results = Path(sys.argv[1])
    names = sys.argv[2:]
    passed = failed = 0
    for name in names:
        status_file = results / f"{name}.status"
        status = status_file.read_text().strip() if status_file.exists() else "missing"
        if status == "pass":
            passed += 1
        else:
            failed += 1
            log = results / f"{name}.log"
            if log.exists():
                tail = log.read_text(errors="replace").splitlines()[-15:]
                print(f"---- {name} (last lines of its log)")
                for line in tail:
                    print(f"    {line}")
        print(f"{name}: {status}")
    if not names:
        print("no tests were listed")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
