#!/usr/bin/env python3
# =============================================================================
# check_sort.py : NumPy recomputation of dumped SORT jobs
# =============================================================================

import json
import sys

import numpy as np

from check_filter import DOUBLE, STRING, CaseError, compare_region, evaluate, find_cases, \
    load_columns, read_bin

# Status codes
ST_OK = 0x00
ST_CAPACITY = 0x10

SORT = 4


def value_ranks(col, rows):
    """Dense ranks of the values in the order of the type, NaNs above +inf."""
    if rows == 0:
        return np.zeros(0, dtype=np.int64)
    if col["type"] == DOUBLE:
        values = col["values"].astype(np.float64)
        nan = np.isnan(values)
        # Adding +0.0 turns -0.0 into +0.0, so the two tie
        plain = np.where(nan, 0.0, values) + 0.0
        unique, ranks = np.unique(plain, return_inverse=True)
        ranks = ranks.reshape(-1).astype(np.int64)
        ranks[nan] = len(unique)
        return ranks
    _, ranks = np.unique(col["values"].astype(np.int64), return_inverse=True)
    return ranks.reshape(-1).astype(np.int64)


def sort_keys(job, columns, rows):
    """Key arrays for numpy.lexsort, the most significant last."""
    keys = []
    for key in reversed(job["keys"]):
        col = columns[key["column"]]
        if col["type"] == STRING:
            raise CaseError(f"STRING column {key['column']} as a sort key")
        ranks = value_ranks(col, rows)
        if key["descending"] and rows > 0:
            ranks = ranks.max() - ranks
        valid = col["valid"]
        ranks = np.where(valid, ranks, 0)
        null_place = valid if key["nulls_first"] else ~valid
        keys.append(ranks)
        keys.append(null_place.astype(np.int64))
    return keys


def expected_ids(job, columns, rows):
    selected = np.nonzero(evaluate(job, columns, rows))[0]
    keys = [key[selected] for key in sort_keys(job, columns, rows)]
    order = np.lexsort(keys) if len(selected) > 0 else np.zeros(0, dtype=np.int64)
    ids = selected[order].astype("<u4")
    if job["topn"] > 0:
        ids = ids[:job["topn"]]
    return ids


def check_case(case):
    try:
        job = json.loads((case / "job.json").read_text())
    except (OSError, ValueError) as error:
        raise CaseError(f"job.json unreadable: {error}")
    if job.get("opcode") != SORT:
        raise CaseError("not a SORT job")
    if not 1 <= len(job["keys"]) <= 4:
        raise CaseError(f"{len(job['keys'])} sort keys")
    rows = job["rows"]
    columns = load_columns(case, job, rows)
    ids = expected_ids(job, columns, rows)
    count = len(ids)
    failures = []

    # Completion record
    record = read_bin(case, "record.bin", 32)
    status = ST_CAPACITY if count > job["capacity"] else ST_OK
    rows_in, rows_out = (rows, count) if status == ST_OK else (0, 0)
    want = (bytes([1, status, SORT, job["ring"]]) + bytes(4)
            + int(job["user_tag"], 16).to_bytes(8, "little")
            + rows_in.to_bytes(8, "little") + rows_out.to_bytes(8, "little"))
    if record != want:
        failures.append(f"record {record.hex()} expected {want.hex()}")
    if status != ST_OK:
        return failures

    # Row ids in order, nothing written past them
    compare_region(case, "ids", ids.tobytes(), failures)
    return failures


def main(argv):
    if len(argv) < 2:
        print("usage: check_sort.py CASE_OR_DIR...", file=sys.stderr)
        return 2
    try:
        cases = find_cases(argv[1:])
    except CaseError as error:
        print(f"ERROR {error}")
        return 2
    if not cases:
        print("ERROR no cases found")
        return 2
    broken = 0
    failed = 0
    for case in cases:
        try:
            failures = check_case(case)
        except (CaseError, KeyError, ValueError, IndexError, TypeError) as error:
            print(f"ERROR {case}: {error}")
            broken += 1
            continue
        for failure in failures:
            print(f"MISMATCH {case}: {failure}")
        failed += bool(failures)
    print(f"check_sort: {len(cases)} cases, {failed} mismatched, {broken} unreadable")
    if broken:
        return 2
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
