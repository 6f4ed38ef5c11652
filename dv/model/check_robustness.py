#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from results import load_meta, read_records  # noqa: E402

REQUIRED = 98
REASON_QUALITY = 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    data, params = load_meta(args.out, "robustness.json")
    rows = data["bursts"]
    records = read_records(args.out, params)
    if len(records) != len(rows):
        print(f"FAIL {len(records)} records in out.txt for {len(rows)} bursts")
        return 1

    # the stored estimate of each source follows the records, as the table does
    stored = {}
    flagged = {"noise": 0, "zero": 0}
    total = {"noise": 0, "zero": 0}
    for row, record in zip(rows, records):
        if record["seq"] != row["seq"] or record["src"] != row["src"]:
            print(f"FAIL record seq {record['seq']} src {record['src']} for burst seq {row['seq']} src {row['src']}")
            return 1
        kind = row["kind"]
        if kind in total:
            total[kind] += 1
            good = (record["fallback"] and record["reason"] == REASON_QUALITY and not record["no_stored"]
                    and row["src"] in stored and record["step"] == stored[row["src"]])
            flagged[kind] += int(bool(good))
        if not record["fallback"]:
            stored[row["src"]] = record["est"]
    failures = 0
    for kind in ("noise", "zero"):
        ok = total[kind] >= 100 and flagged[kind] >= REQUIRED * total[kind] // 100
        failures += 0 if ok else 1
        print(f"{kind}: {flagged[kind]} of {total[kind]} flagged and given the stored estimate "
              f"(need {REQUIRED}%)  {'pass' if ok else 'FAIL'}")
    print("PASS robustness" if not failures else "FAIL robustness")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
