#!/usr/bin/env python3
"""Check a synthesis run record and print its figures; negative slack fails."""

import json
import re
import sys


def main():
    stem = sys.argv[1]
    try:
        with open(f"{stem}.run.json", encoding="utf-8") as handle:
            record = json.load(handle)
        with open(f"{stem}.slack", encoding="utf-8") as handle:
            slack = float(handle.read().strip())
        with open(f"{stem}.log", encoding="utf-8") as handle:
            log = handle.read()
    except (OSError, ValueError) as error:
        print(f"synth: result unreadable ({error})")
        return 1
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        print(f"synth: run record says {record.get('end')} with exit code {record.get('exit_code')}")
        return 1
    figures = dict(re.findall(r"^(cells|registers|area) (\S+)$", log, re.M))
    if len(figures) != 3 or slack >= 1e29:
        print("synth: the report lacks cells, area or a timed path")
        return 1
    print(f"synth: {figures['cells']} cells, {figures['registers']} registers, area {figures['area']}, "
          f"worst slack {slack:.1f} ps")
    return 1 if slack < 0 else 0


if __name__ == "__main__":
    sys.exit(main())
