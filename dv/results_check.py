#!/usr/bin/env python3
# =============================================================================
# results_check.py : verdict of a cocotb results file
# =============================================================================
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def main():
    path = Path(sys.argv[1])
    if not path.exists():
        print(f"{path}: no results file, so no test ran")
        return 1
    tests = failures = 0
    for case in ElementTree.parse(path).iter("testcase"):
        tests += 1
        failures += case.find("failure") is not None or case.find("error") is not None
    print(f"{path.parent.name}: {tests - failures} passed, {failures} failed")
    return 1 if failures or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
