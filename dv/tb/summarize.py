#!/usr/bin/env python3
"""Summarize top-level cases: one line per case and a closing count."""

import re
import sys
from pathlib import Path

COUNT_LINE = re.compile(r"^(\d+) passed, (\d+) failed\s*$")


def case_result(folder: Path) -> tuple[bool, str]:
    result_file = folder / "result"
    if not result_file.exists():
        return False, "no result"
    result = result_file.read_text().strip()
    log_file = folder / "sim.log"
    counts = []
    if log_file.exists():
        counts = [COUNT_LINE.match(line) for line in log_file.read_text(errors="replace").splitlines()]
        counts = [match for match in counts if match]
    if result != "pass":
        detail = result
        if counts:
            detail += f" ({counts[-1].group(0).strip()})"
        return False, detail
    if not counts:
        return False, "simulation ended without its count line"
    passed, failed = int(counts[-1].group(1)), int(counts[-1].group(2))
    if failed or not passed:
        return False, f"fail ({passed} passed, {failed} failed)"
    rates = []
    for line in log_file.read_text(errors="replace").splitlines():
        if line.startswith("RATE "):
            rates.append(" ".join(line.split()[1:3]))
    detail = f"pass ({passed} checks)"
    if rates:
        detail += ", rate " + ", ".join(rates)
    return True, detail


def main() -> int:
    if len(sys.argv) < 2:
        print("usage: summarize.py OUTDIR CASE...")
        return 1
    out = Path(sys.argv[1])
    cases = sys.argv[2:]
    passed = failed = 0
    for case in cases:
        ok, detail = case_result(out / case)
        print(f"{case}: {detail}")
        if ok:
            passed += 1
        else:
            failed += 1
            log_file = out / case / "sim.log"
            if not log_file.exists():
                log_file = out / case / "gen.log"
            if log_file.exists():
                for line in log_file.read_text(errors="replace").splitlines()[-10:]:
                    print(f"    {line}")
    if not cases:
        print("no top-level cases found")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
