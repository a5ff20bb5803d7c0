# Block verdicts against kyupy's

import argparse
import json
import os
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--verdicts", required=True)
    parser.add_argument("--results", required=True)
    args = parser.parse_args()

    with open(args.verdicts) as stream:
        expected = json.load(stream)

    counts = {"PASS": 0, "FAIL": 0}
    mismatches, broken = [], []
    for entry in expected["verdicts"]:
        name = f"fault_{entry['fault']}"
        path = os.path.join(args.results, f"{name}.txt")
        verdict = ""
        if os.path.exists(path):
            with open(path) as stream:
                fields = stream.read().split()
            verdict = fields[1] if len(fields) == 2 else ""
        if verdict not in counts:
            broken.append(name)
            print(f"kl_verdicts: {name} did not complete, see {args.results}/{name}.log")
            continue
        counts[verdict] += 1
        kyupy = "FAIL" if entry["detected"] else "PASS"
        if verdict != kyupy:
            mismatches.append(name)
            print(f"kl_verdicts: mismatch {name} {entry['kind']} line {entry['line']}: "
                  f"block {verdict}, kyupy {kyupy}")

    detected = sum(1 for entry in expected["verdicts"] if entry["detected"])
    print(f"kl_verdicts: {len(expected['verdicts'])} faults, {expected['patterns']} patterns")
    print(f"kl_verdicts: block FAIL {counts['FAIL']}, PASS {counts['PASS']}, "
          f"not completed {len(broken)}")
    print(f"kl_verdicts: kyupy detected {detected}, not detected "
          f"{len(expected['verdicts']) - detected}")
    print(f"kl_verdicts: {len(mismatches)} mismatches")
    if counts["PASS"] == 0 or counts["FAIL"] == 0:
        print("kl_verdicts: only one verdict occurred")
        return 1
    return 1 if mismatches or broken else 0


if __name__ == "__main__":
    sys.exit(main())
