#!/usr/bin/env python3
# =============================================================================
# check_groupby.py : NumPy recomputation of dumped GROUPBY jobs
# =============================================================================

import json
import sys
from pathlib import Path

import numpy as np

from check_filter import WIDTHS, CaseError, evaluate, find_cases, load_columns, read_bin

# Aggregate functions
COUNT_STAR, COUNT, SUM, MIN, MAX = range(5)

# Status codes
ST_OK = 0x00
ST_BAD_JOB = 0x04
ST_SCRATCH_SMALL = 0x0B
ST_CAPACITY = 0x10
ST_PART_OVERFLOW = 0x11

# Key hash and partition bits
HASH_LOW = 0x9E3779B97F4A7C15
HASH_HIGH = 0xC2B2AE3D27D4EB4F
MASK64 = (1 << 64) - 1
PART_SHIFT = 58
PARTS = 64
ADDR_LIMIT = 1 << 48

RECORD = 64
INT64_MIN = -(1 << 63)
INT64_MAX = (1 << 63) - 1


def key_bytes(job, columns, rows):
    """Key bytes and null bits of every row, 17 bytes a row."""
    key = np.zeros((rows, 17), dtype=np.uint8)
    pos = 0
    for index in range(job["keys"]):
        col = columns[index]
        width = WIDTHS[col["type"]]
        raw = np.frombuffer(col["raw"], dtype=np.uint8)[:rows * width].reshape(rows, width)
        key[:, pos:pos + width] = np.where(col["valid"][:, None], raw, 0)
        key[:, 16] |= np.where(col["valid"], 0, 1 << index).astype(np.uint8)
        pos += width
    return key


def key_hash(key):
    """64-bit hash of a 16-byte key, null columns already zero."""
    low = int.from_bytes(bytes(key[:8]), "little") * HASH_LOW
    high = int.from_bytes(bytes(key[8:16]), "little") * HASH_HIGH
    return ((low >> 64) ^ (low & MASK64) ^ (high >> 64) ^ (high & MASK64)) & MASK64


def restart_status(job, records):
    """Status of the partitioned restart, or None when it passes."""
    rows = job["rows"]
    need = 64 * rows + 8192
    scratch = int(job["scratch_addr"], 16)
    if int(job["scratch_size"], 16) < need:
        return ST_SCRATCH_SMALL
    if scratch % 128 != 0 or scratch + need > ADDR_LIMIT:
        return ST_BAD_JOB
    counts = [0] * PARTS
    for record in records:
        counts[key_hash(record[:16]) >> PART_SHIFT] += 1
    if max(counts) > job["max_groups"]:
        return ST_PART_OVERFLOW
    return None


def exact_sums(values, groups, count):
    """Exact per-group sums of int64 values as Python ints."""
    values = values.astype(np.int64)
    high = np.zeros(count, dtype=np.int64)
    low = np.zeros(count, dtype=np.int64)
    np.add.at(high, groups, values >> 32)
    np.add.at(low, groups, values & 0xFFFFFFFF)
    return [int(h) * (1 << 32) + int(lo) for h, lo in zip(high, low)]


def expected_records(job, columns, rows):
    selected = evaluate(job, columns, rows)
    key = key_bytes(job, columns, rows)[selected]
    if len(key) == 0:
        return []
    unique, groups = np.unique(key, axis=0, return_inverse=True)
    groups = groups.reshape(-1)
    count = len(unique)
    records = np.zeros((count, RECORD), dtype=np.uint8)
    records[:, :17] = unique
    fields = [[0] * count for _ in range(3)]

    for agg, desc in enumerate(job["aggs"]):
        func = desc["func"]
        col = columns[desc["column"]]
        valid = col["valid"][selected]
        if func == COUNT_STAR:
            fields[agg] = np.bincount(groups, minlength=count).tolist()
            continue
        if func == COUNT:
            fields[agg] = np.bincount(groups[valid], minlength=count).tolist()
            continue
        values = col["values"][selected][valid].astype(np.int64)
        owner = groups[valid]
        seen = np.bincount(owner, minlength=count) > 0
        if func == SUM:
            sums = exact_sums(values, owner, count)
            for group in range(count):
                if sums[group] < INT64_MIN or sums[group] > INT64_MAX:
                    records[group, 18] |= 1 << agg
            fields[agg] = sums
        else:
            best = np.full(count, INT64_MAX if func == MIN else INT64_MIN, dtype=np.int64)
            (np.minimum if func == MIN else np.maximum).at(best, owner, values)
            fields[agg] = best.tolist()
        for group in range(count):
            if not seen[group]:
                records[group, 17] |= 1 << agg
                fields[agg][group] = 0

    # Fields hold the low 64 bits
    for agg in range(3):
        for group in range(count):
            value = int(fields[agg][group]) & ((1 << 64) - 1)
            records[group, 32 + 8 * agg:40 + 8 * agg] = list(value.to_bytes(8, "little"))
    return sorted(bytes(row) for row in records)


def check_case(case):
    try:
        job = json.loads((case / "job.json").read_text())
    except (OSError, ValueError) as error:
        raise CaseError(f"job.json unreadable: {error}")
    if job.get("opcode") != 3:
        raise CaseError("not a GROUPBY job")
    rows = job["rows"]
    columns = load_columns(case, job, rows)
    expected = expected_records(job, columns, rows)
    groups = len(expected)
    failures = []

    # Completion record, either code when both limits are passed
    record = read_bin(case, "record.bin", 32)
    allowed = []
    if groups > job["max_groups"] and not job.get("partition", 0):
        allowed.append(ST_PART_OVERFLOW)
    elif groups > job["max_groups"]:
        restart = restart_status(job, expected)
        if restart is not None:
            allowed.append(restart)
    if groups > job["capacity"] and (not allowed or allowed[0] == ST_PART_OVERFLOW):
        allowed.append(ST_CAPACITY)
    if not allowed:
        allowed.append(ST_OK)
    status = record[1] if record[1] in allowed else allowed[0]
    rows_in, rows_out = (rows, groups) if status == ST_OK else (0, 0)
    want = (bytes([1, status, 3, job["ring"]]) + bytes(4)
            + int(job["user_tag"], 16).to_bytes(8, "little")
            + rows_in.to_bytes(8, "little") + rows_out.to_bytes(8, "little"))
    if record != want:
        failures.append(f"record {record.hex()} expected {want.hex()}")
    if status != ST_OK:
        return failures

    # Records as a set, and nothing written past them
    out = read_bin(case, "out_grp.bin")
    pre = read_bin(case, "pre_grp.bin", len(out))
    if RECORD * groups > len(out):
        failures.append(f"{groups} records expected in a {len(out)}-byte region")
        return failures
    got = sorted(out[RECORD * i:RECORD * (i + 1)] for i in range(groups))
    if got != expected:
        missing = [rec for rec in expected if rec not in got]
        extra = [rec for rec in got if rec not in expected]
        failures.append(f"{len(missing)} records missing, {len(extra)} unexpected"
                        + (f", first missing {missing[0].hex()}" if missing else "")
                        + (f", first unexpected {extra[0].hex()}" if extra else ""))
        if not missing and not extra:
            failures.append("a record is duplicated")
    tail = RECORD * groups
    if out[tail:] != pre[tail:]:
        first = next(i for i in range(tail, len(out)) if out[i] != pre[i])
        failures.append(f"byte {first} past the {groups} records was written")
    return failures


def main(argv):
    if len(argv) < 2:
        print("usage: check_groupby.py CASE_OR_DIR...", file=sys.stderr)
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
        except (CaseError, KeyError, ValueError, IndexError) as error:
            print(f"ERROR {case}: {error}")
            broken += 1
            continue
        for failure in failures:
            print(f"MISMATCH {case}: {failure}")
        failed += bool(failures)
    print(f"check_groupby: {len(cases)} cases, {failed} mismatched, {broken} unreadable")
    if broken:
        return 2
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
