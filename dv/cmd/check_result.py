#!/usr/bin/env python3
"""Fails unless a testbench log ends with a clean "N passed, M failed" line."""
import re
import sys

lines = open(sys.argv[1]).read().splitlines()
result = [l for l in lines if re.fullmatch(r"\d+ passed, \d+ failed", l.strip())]
if not result:
    print("check_result: no result line in", sys.argv[1])
    sys.exit(1)
passed, failed = map(int, re.findall(r"\d+", result[-1]))
if failed or passed == 0:
    print(f"check_result: {passed} passed, {failed} failed")
    sys.exit(1)
if any(l.startswith("%Error") or "Assertion failed" in l for l in lines):
    print("check_result: assertion or runtime error in the log")
    sys.exit(1)
print(f"{passed} passed, {failed} failed")
