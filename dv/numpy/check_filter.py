#!/usr/bin/env python3
# =============================================================================
# check_filter.py : NumPy recomputation of dumped FILTER jobs
# =============================================================================

import json
import re
import sys
from pathlib import Path

import numpy as np

# Type codes
INT8, INT16, INT32, INT64, DATE, DECIMAL64, DOUBLE, STRING = range(8)
DTYPES = {INT8: "<i1", INT16: "<i2", INT32: "<i4", INT64: "<i8",
          DATE: "<i4", DECIMAL64: "<i8", DOUBLE: "<f8", STRING: "<u4"}
WIDTHS = {INT8: 1, INT16: 2, INT32: 4, INT64: 8, DATE: 4, DECIMAL64: 8, DOUBLE: 8, STRING: 4}

# Leaf operators
EQ, NE, LT, LE, GT, GE, BETWEEN, IS_NULL, NOT_NULL, LIKE, ILIKE = range(11)

# Status codes
ST_OK = 0x00
ST_CAPACITY = 0x10


class CaseError(Exception):
    pass


def read_bin(case, name, size=None):
    path = case / name
    if not path.is_file():
        raise CaseError(f"missing file {name}")
    data = path.read_bytes()
    if size is not None and len(data) != size:
        raise CaseError(f"{name} holds {len(data)} bytes, expected {size}")
    return data


def bits_to_float(raw):
    return np.frombuffer(int(raw, 16).to_bytes(8, "little"), dtype="<f8")[0]


def signed64(raw):
    value = int(raw, 16)
    return value - (1 << 64) if value >= 1 << 63 else value


# Comparisons in the total order: -0 equals +0, NaNs equal and above +inf
def compare_double(values, oper, const):
    nan = np.isnan(values)
    if np.isnan(const):
        eq, lt, gt = nan, ~nan, np.zeros_like(nan)
    else:
        with np.errstate(invalid="ignore"):
            eq = ~nan & (values == const)
            lt = ~nan & (values < const)
            gt = nan | (values > const)
    return {EQ: eq, NE: ~eq, LT: lt, LE: lt | eq, GT: gt, GE: gt | eq}[oper]


def compare_int(values, oper, const):
    values = values.astype(np.int64)
    const = np.int64(const)
    return {EQ: values == const, NE: values != const, LT: values < const,
            LE: values <= const, GT: values > const, GE: values >= const}[oper]


def like_regex(job, fold):
    length = min(job["pattern_length"], 64)
    pattern = bytes.fromhex(job["pattern"])[:length]
    classes = job["pattern_class"][:length]
    parts = []
    for byte, cls in zip(pattern, classes):
        if cls == 1:
            parts.append(b".")
        elif cls == 2:
            parts.append(b".*")
        else:
            char = bytes([byte]).lower() if fold else bytes([byte])
            parts.append(re.escape(char))
    return re.compile(b"".join(parts), re.DOTALL)


def eval_leaf(job, leaf, columns):
    col = columns[leaf["column"]]
    oper = leaf["oper"]
    null = ~col["valid"]
    if oper == IS_NULL:
        return null, np.zeros_like(null)
    if oper == NOT_NULL:
        return ~null, np.zeros_like(null)
    if col["type"] == STRING:
        if oper not in (LIKE, ILIKE):
            raise CaseError(f"operator {oper} on a STRING column")
        fold = oper == ILIKE
        regex = like_regex(job, fold)
        offsets = col["values"].astype(np.int64)
        starts = np.maximum.accumulate(offsets[:-1])
        text = col["strings"]
        hit = np.zeros(len(null), dtype=bool)
        for row in range(len(null)):
            chunk = text[starts[row]:offsets[row + 1]]
            if fold:
                chunk = chunk.lower()
            hit[row] = regex.fullmatch(chunk) is not None
    elif col["type"] == DOUBLE:
        low = bits_to_float(leaf["const_a"])
        if oper == BETWEEN:
            high = bits_to_float(leaf["const_b"])
            hit = compare_double(col["values"], GE, low) & compare_double(col["values"], LE, high)
        else:
            hit = compare_double(col["values"], oper, low)
    else:
        low = signed64(leaf["const_a"])
        if oper == BETWEEN:
            high = signed64(leaf["const_b"])
            hit = compare_int(col["values"], GE, low) & compare_int(col["values"], LE, high)
        else:
            hit = compare_int(col["values"], oper, low)
    return hit & ~null, null


def negate(item, ref):
    true, unknown = item
    if ref & 0x80:
        return ~true & ~unknown, unknown
    return true, unknown


# Three-valued tree over (true, unknown) pairs
def evaluate(job, columns, rows):
    if job["nleaves"] == 0:
        return np.ones(rows, dtype=bool)
    items = {}
    for index, leaf in enumerate(job["leaves"]):
        items[index] = eval_leaf(job, leaf, columns)
    for index, node in enumerate(job["nodes"]):
        left_t, left_u = negate(items[node["left"] & 0x1F], node["left"])
        right_t, right_u = negate(items[node["right"] & 0x1F], node["right"])
        left_f, right_f = ~left_t & ~left_u, ~right_t & ~right_u
        if node["op"] == 1:
            true, false = left_t | right_t, left_f & right_f
        else:
            true, false = left_t & right_t, left_f | right_f
        items[16 + index] = (true, ~true & ~false)
    true, _ = negate(items[job["root"] & 0x1F], job["root"])
    return true


def load_columns(case, job, rows):
    columns = []
    for index, desc in enumerate(job["columns"]):
        ctype = desc["type"]
        count = rows + 1 if ctype == STRING else rows
        raw = read_bin(case, f"col{index}.bin", count * WIDTHS[ctype])
        col = {"type": ctype, "raw": raw,
               "values": np.frombuffer(raw, dtype=DTYPES[ctype])}
        if desc["nullable"]:
            bitmap = np.frombuffer(read_bin(case, f"col{index}_nulls.bin", (rows + 7) // 8),
                                   dtype=np.uint8)
            col["valid"] = np.unpackbits(bitmap, bitorder="little")[:rows].astype(bool)
        else:
            col["valid"] = np.ones(rows, dtype=bool)
        if ctype == STRING:
            col["strings"] = read_bin(case, f"col{index}_strings.bin")
        columns.append(col)
    return columns


def compare_region(case, name, expected, failures):
    out = read_bin(case, f"out_{name}.bin")
    pre = read_bin(case, f"pre_{name}.bin", len(out))
    if len(expected) > len(out):
        failures.append(f"{name}: {len(expected)} bytes expected in a {len(out)}-byte region")
        return
    got = out[:len(expected)]
    if got != expected:
        first = next(i for i in range(len(expected)) if got[i] != expected[i])
        failures.append(f"{name}: byte {first} is 0x{got[first]:02x}, "
                        f"expected 0x{expected[first]:02x}")
    if out[len(expected):] != pre[len(expected):]:
        first = next(i for i in range(len(expected), len(out)) if out[i] != pre[i])
        failures.append(f"{name}: byte {first} past the output was written")


def check_case(case):
    try:
        job = json.loads((case / "job.json").read_text())
    except (OSError, ValueError) as error:
        raise CaseError(f"job.json unreadable: {error}")
    rows = job["rows"]
    columns = load_columns(case, job, rows)
    selected = evaluate(job, columns, rows)
    ids = np.nonzero(selected)[0].astype("<u4")
    count = len(ids)
    failures = []

    # Completion record
    record = read_bin(case, "record.bin", 32)
    status = ST_CAPACITY if count > job["capacity"] else ST_OK
    rows_in, rows_out = (rows, count) if status == ST_OK else (0, 0)
    expected = (bytes([1, status, 1, job["ring"]]) + bytes(4)
                + int(job["user_tag"], 16).to_bytes(8, "little")
                + rows_in.to_bytes(8, "little") + rows_out.to_bytes(8, "little"))
    if record != expected:
        failures.append(f"record {record.hex()} expected {expected.hex()}")
    if status != ST_OK:
        return failures

    # Selection vector and projected columns
    compare_region(case, "sel", ids.tobytes(), failures)
    for index, desc in enumerate(job["columns"]):
        if not desc["project"]:
            continue
        width = WIDTHS[desc["type"]]
        raw = np.frombuffer(columns[index]["raw"], dtype=np.uint8).reshape(rows, width)
        compare_region(case, f"val{index}", raw[ids].tobytes(), failures)
        if desc["nullable"]:
            bits = np.packbits(columns[index]["valid"][ids], bitorder="little")
            compare_region(case, f"nul{index}", bits.tobytes(), failures)
    return failures


def find_cases(paths):
    cases = []
    for path in map(Path, paths):
        if (path / "job.json").exists():
            cases.append(path)
        elif path.is_dir():
            cases.extend(sorted(p.parent for p in path.glob("*/job.json")))
        else:
            raise CaseError(f"{path} is not a case or a directory of cases")
    return cases


def main(argv):
    if len(argv) < 2:
        print("usage: check_filter.py CASE_OR_DIR...", file=sys.stderr)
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
    print(f"check_filter: {len(cases)} cases, {failed} mismatched, {broken} unreadable")
    if broken:
        return 2
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
