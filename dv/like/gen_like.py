#!/usr/bin/env python3
# ============================================================================
# gen_like.py : LIKE test vectors with verdicts from Python re
# ============================================================================
"""Writes the jobs of one omq_like unit test and the verdict of every row.

Usage: gen_like.py <test> <seed> <output file>

Verdicts come from Python's re module, not from the design: a pattern is
translated to a bytes regex (literal bytes escaped, _ to ., % to .*) and
matched with re.fullmatch and re.DOTALL. ILIKE folds A to Z to a to z on both
sides. A null row is unknown.
"""

import random
import re
import sys

LITERAL, ANY_ONE, ANY_SEQ, RESERVED = 0, 1, 2, 3
FALSE, TRUE, UNKNOWN = 0, 1, 2

MODE_SCAN, MODE_BUILD_B, MODE_AGGREGATE, MODE_GROUP_OUT, MODE_RUN_GEN = 0, 2, 6, 7, 8
TAKING_PART = (MODE_SCAN, MODE_AGGREGATE, MODE_RUN_GEN)
OPER_LIKE, OPER_ILIKE = 9, 10

# Job kinds: how the bench ends the job
NORMAL, FLUSH, RESET, FLUSH_WALK = 0, 1, 2, 3

# Row packing: fill every transfer, or close transfers early at random
GREEDY, RANDOM_CLOSE = 0, 1


# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------

def fold(data):
    return bytes(b | 0x20 if 0x41 <= b <= 0x5A else b for b in data)


def to_regex(pattern, classes, ilike):
    parts = []
    for byte, cls in zip(pattern, classes):
        if cls == ANY_ONE:
            parts.append(b".")
        elif cls == ANY_SEQ:
            parts.append(b".*")
        else:
            literal = fold(bytes([byte])) if ilike else bytes([byte])
            parts.append(re.escape(literal))
    return re.compile(b"".join(parts), re.DOTALL)


def verdict(regex, ilike, row):
    if row is None:
        return UNKNOWN
    subject = fold(row) if ilike else row
    return TRUE if regex.fullmatch(subject) else FALSE


# ----------------------------------------------------------------------------
# Jobs
# ----------------------------------------------------------------------------

class Job:
    def __init__(self, rng, pattern, classes, rows, ilike=False, mode=MODE_SCAN,
                 nleaves=None, leaf=None, kind=NORMAL, cut=0, pack=RANDOM_CLOSE,
                 like=True):
        self.pattern = bytes(pattern)
        self.classes = list(classes)
        self.rows = list(rows)
        self.ilike = ilike
        self.mode = mode
        self.like = like
        self.nleaves = nleaves if nleaves is not None else rng.randint(1, 16)
        self.leaf = leaf if leaf is not None else rng.randrange(self.nleaves)
        self.kind = kind
        self.cut = cut
        self.pack = pack

    def part(self):
        has_leaf = self.like and self.leaf < self.nleaves
        return int(has_leaf and self.mode in TAKING_PART and len(self.rows) > 0)

    def lines(self):
        regex = to_regex(self.pattern, self.classes, self.ilike)
        yield "job %d %d %d %d %d %d %d %d %d %d %d" % (
            self.kind, int(self.ilike), self.nleaves, self.leaf, int(self.like), self.mode,
            len(self.rows), len(self.pattern), self.part(), self.pack, self.cut)
        yield "pat " + " ".join("%02x" % b for b in self.pattern)
        yield "cls " + " ".join(str(c) for c in self.classes)
        for row in self.rows:
            if row is None:
                yield "row 1 %d 0" % UNKNOWN
            else:
                yield "row 0 %d %d %s" % (verdict(regex, self.ilike, row), len(row),
                                          " ".join("%02x" % b for b in row))


def parse(text):
    """Pattern text with % and _ as wildcards, every other character literal."""
    pattern = text.encode("latin-1")
    classes = [ANY_SEQ if c == ord("%") else ANY_ONE if c == ord("_") else LITERAL
               for c in pattern]
    return pattern, classes


def random_pattern(rng, alphabet, length, pct=0.15, under=0.1):
    pattern = []
    classes = []
    for _ in range(length):
        draw = rng.random()
        if draw < pct:
            pattern.append(ord("%"))
            classes.append(ANY_SEQ)
        elif draw < pct + under:
            pattern.append(ord("_"))
            classes.append(ANY_ONE)
        else:
            pattern.append(rng.choice(alphabet))
            classes.append(LITERAL)
    return bytes(pattern), classes


def random_row(rng, alphabet, max_len, null_pct=0.1, empty_pct=0.05):
    draw = rng.random()
    if draw < null_pct:
        return None
    if draw < null_pct + empty_pct:
        return b""
    return bytes(rng.choice(alphabet) for _ in range(rng.randint(1, max_len)))


def planted_rows(rng, pattern, classes, alphabet, count, max_len):
    """Rows drawn so that about half match: wildcards filled at random."""
    rows = []
    for _ in range(count):
        if rng.random() < 0.5:
            rows.append(random_row(rng, alphabet, max_len))
            continue
        row = bytearray()
        for byte, cls in zip(pattern, classes):
            if cls == ANY_SEQ:
                row += bytes(rng.choice(alphabet) for _ in range(rng.randint(0, 6)))
            elif cls == ANY_ONE:
                row.append(rng.choice(alphabet))
            else:
                row.append(byte)
        if row and rng.random() < 0.2:
            row[rng.randrange(len(row))] = rng.choice(alphabet)
        rows.append(bytes(row))
    return rows


SMALL = b"abc"
LETTERS = b"abcABC"
ALL_BYTES = bytes(range(256))


def random_job(rng, ilike=False, max_len=40, rows=None, pack=RANDOM_CLOSE):
    alphabet = LETTERS if ilike else SMALL
    pattern, classes = random_pattern(rng, alphabet, rng.randint(0, 12))
    count = rows if rows is not None else rng.randint(1, 120)
    return Job(rng, pattern, classes, planted_rows(rng, pattern, classes, alphabet, count,
                                                     max_len), ilike=ilike, pack=pack)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

def text_job(rng, text, rows, **options):
    pattern, classes = parse(text)
    return Job(rng, pattern, classes, rows, **options)


def test_first_row_after_reset(rng):
    # The first row of each job is one that a stale state would get wrong
    return [text_job(rng, "a%", [b"ba", b"ab", b"a"]),
            text_job(rng, "%", [b"ab", b"", None, b"x"]),
            text_job(rng, "a%", [b"ba", b"ab", b"a"]),
            text_job(rng, "b", [b"b", b"ab"])]


def test_first_row_after_flush(rng):
    cut = random_job(rng, rows=200, max_len=30)
    cut.kind, cut.cut = FLUSH, 5
    return [cut, text_job(rng, "%", [b"ab", b"cd", b""]),
            text_job(rng, "ab", [b"ab", b"abc"]),
            text_job(rng, "a%", [b"ba", b"ab"])]


def test_zero_rows(rng):
    return [text_job(rng, "%", []),
            text_job(rng, "a%", [], mode=MODE_AGGREGATE),
            text_job(rng, "%", [b"ab", b""]),
            text_job(rng, "a", [], mode=MODE_RUN_GEN),
            text_job(rng, "b%", [b"b", b"ab"])]


def test_no_part(rng):
    # The LIKE leaf sits past NLEAVES, or the phase does not read rows
    jobs = [text_job(rng, "%", [b"a"] * 9, nleaves=3, leaf=5),
            text_job(rng, "%", [b"a"] * 9, nleaves=0, leaf=0),
            text_job(rng, "%", [b"a"] * 9, like=False),
            text_job(rng, "%", [b"a"] * 9, mode=MODE_BUILD_B),
            text_job(rng, "%", [b"a"] * 9, mode=MODE_GROUP_OUT)]
    for mode in TAKING_PART:
        jobs.append(text_job(rng, "a%", [b"ab", b"ba", None] * 5, mode=mode))
    return jobs


def test_ilike_case_bytes(rng):
    special = bytes([0x40, 0x5B, 0x60, 0x7B, 0x41, 0x61, 0x5A, 0x7A, 0xC1, 0xE1, 0x80, 0xFF])
    jobs = []
    for text in (b"\x40", b"\x5b", b"\x60", b"\x7b", b"a", b"A", b"z", b"Z", b"\xc1", b"\xe1",
                 b"\x80", b"\xff", b"%\xc1%", b"@a[Z`{"):
        rows = [bytes([b]) for b in special]
        rows += [bytes(rng.choice(special) for _ in range(rng.randint(1, 8))) for _ in range(30)]
        rows += [b"@A[z`{", b"@a[Z`{", b"`A{z@["]
        classes = [ANY_SEQ if b == ord("%") else LITERAL for b in text]
        jobs.append(Job(rng, text, classes, rows, ilike=True))
        jobs.append(Job(rng, text, classes, rows, ilike=False))
    return jobs


def test_ilike_random(rng):
    jobs = [random_job(rng, ilike=True) for _ in range(40)]
    for job in jobs[::2]:
        job.ilike = False
    return jobs


def test_pct_positions(rng):
    rows = [b"", b"a", b"b", b"ab", b"ba", b"aab", b"abb", b"acb", b"bca", b"aa", b"abab",
            b"cab", b"abc"]
    jobs = []
    for text in ("a%b", "%a", "a%", "%_%", "%%a%%", "%a%b%", "a%%b", "%", "%%", "_%", "%_",
                 "a_%_b"):
        extra = [bytes(rng.choice(SMALL) for _ in range(rng.randint(0, 20))) for _ in range(40)]
        jobs.append(text_job(rng, text, rows + extra))
    return jobs


def test_empty_after_pct(rng):
    rows = [b"", b"a", None, b"", b"abc"]
    return [text_job(rng, "%", rows), text_job(rng, "", rows), text_job(rng, "%", rows),
            text_job(rng, "", rows * 5)]


def test_sixteen_empty_rows_last(rng):
    jobs = []
    for lead in range(0, 10):
        rows = [b"ab"] * lead + [b""] * 16
        jobs.append(text_job(rng, "", rows, pack=GREEDY))
        jobs.append(text_job(rng, "%", rows[:-1] + [None], pack=GREEDY))
    return jobs


def test_class3(rng):
    jobs = []
    for _ in range(20):
        pattern, classes = random_pattern(rng, SMALL + b"%_", rng.randint(1, 10))
        classes = [RESERVED if c == LITERAL and rng.random() < 0.5 else c for c in classes]
        rows = planted_rows(rng, pattern, classes, SMALL + b"%_", 40, 16)
        jobs.append(Job(rng, pattern, classes, rows, ilike=rng.random() < 0.3))
    # A % or _ byte with class 3 is a literal
    jobs.append(Job(rng, b"a%_", [LITERAL, RESERVED, RESERVED], [b"a%_", b"abc", b"a%x"]))
    return jobs


def test_beat_boundary(rng):
    jobs = []
    # Rows that fill whole transfers, so every match ends on slot 15 and
    # every row starts on slot 0
    rows = [b"x" * 13 + b"abc", b"abc" + b"y" * 13, b"abc" * 5 + b"d", b"q" * 16]
    jobs.append(text_job(rng, "%abc", rows * 3, pack=GREEDY))
    jobs.append(text_job(rng, "abc%", rows * 3, pack=GREEDY))
    # Rows whose lengths add up to 16, so the second ends on the boundary
    for first in range(1, 16):
        a = bytes(rng.choice(SMALL) for _ in range(first))
        b = bytes(rng.choice(SMALL) for _ in range(16 - first - 3)) + b"abc"
        jobs.append(text_job(rng, "%abc", [a, b] * 4, pack=GREEDY))
        jobs.append(text_job(rng, "abc%", [a, b"abc" + b[3:]] * 4, pack=GREEDY))
    # Strings that end on a boundary and cross several
    for length in (16, 32, 48, 15, 17, 31, 33):
        row = bytes(rng.choice(SMALL) for _ in range(length - 2)) + b"ca"
        jobs.append(text_job(rng, "%ca", [row, row[:-1] + b"b", row], pack=GREEDY))
        jobs.append(text_job(rng, "%c_", [row] * 3, pack=RANDOM_CLOSE))
    return jobs


def test_special_patterns(rng):
    rows = [b"", None, b"a", b"ab", b"abc", b"_", b"%"] + \
           [bytes(rng.choice(SMALL) for _ in range(rng.randint(0, 24))) for _ in range(60)]
    jobs = []
    for text in ("", "%", "%%%", "_", "__", "_a", "a_", "_abc", "abc_", "_%_", "%%_%%", "a%%%b"):
        jobs.append(text_job(rng, text, rows))
    return jobs


def test_pattern_64(rng):
    jobs = []
    literal = bytes(rng.choice(SMALL) for _ in range(64))
    rows = [literal, literal[:-1], literal + b"a", literal[:63] + b"x", b"", None]
    jobs.append(Job(rng, literal, [LITERAL] * 64, rows * 4))
    for _ in range(8):
        pattern, classes = random_pattern(rng, SMALL, 64, pct=0.05, under=0.1)
        rows = planted_rows(rng, pattern, classes, SMALL, 30, 100)
        jobs.append(Job(rng, pattern, classes, rows, ilike=rng.random() < 0.3))
    pattern = b"%" + literal[:62] + b"%"
    jobs.append(Job(rng, pattern, [ANY_SEQ] + [LITERAL] * 62 + [ANY_SEQ],
                    [b"zz" + literal[:62] + b"zz", literal[:62], literal[:61]] * 3))
    return jobs


def test_empty_null_mix(rng):
    jobs = []
    for _ in range(12):
        pattern, classes = random_pattern(rng, SMALL, rng.randint(0, 6))
        rows = [random_row(rng, SMALL, 6, null_pct=0.3, empty_pct=0.3) for _ in range(150)]
        jobs.append(Job(rng, pattern, classes, rows, pack=rng.choice((GREEDY, RANDOM_CLOSE))))
    jobs.append(text_job(rng, "%", [None] * 40, pack=GREEDY))
    jobs.append(text_job(rng, "", [b""] * 40 + [None] * 3, pack=GREEDY))
    return jobs


def test_long_strings(rng):
    jobs = []
    for text in ("%abc%", "%abc", "abc%", "%a_c%b%", "%"):
        rows = []
        for _ in range(6):
            row = bytearray(rng.choice(b"ab") for _ in range(1024))
            if rng.random() < 0.6:
                at = rng.randrange(1021)
                row[at:at + 3] = b"abc"
            rows.append(bytes(row))
        rows += [bytes(row[:1021]) + b"abc" for row in rows[:2]]
        jobs.append(text_job(rng, text, rows + [None, b""]))
    return jobs


def test_random(rng):
    jobs = [random_job(rng, ilike=rng.random() < 0.25,
                       pack=rng.choice((GREEDY, RANDOM_CLOSE))) for _ in range(30)]
    for _ in range(3):
        pattern, classes = random_pattern(rng, ALL_BYTES, rng.randint(0, 20))
        rows = planted_rows(rng, pattern, classes, ALL_BYTES, 60, 40)
        jobs.append(Job(rng, pattern, classes, rows, ilike=rng.random() < 0.5))
    return jobs


def test_flush_mid_row(rng):
    jobs = []
    for cut in (1, 2, 3, 7):
        job = random_job(rng, rows=300, max_len=60)
        job.kind, job.cut = FLUSH, cut
        jobs += [job, random_job(rng, rows=60)]
    return jobs


def test_flush_mid_walk(rng):
    jobs = []
    for _ in range(4):
        pattern, classes = random_pattern(rng, SMALL, 64)
        job = Job(rng, pattern, classes, [b"abc"] * 20)
        job.kind = FLUSH_WALK
        jobs += [job, random_job(rng, rows=50)]
    return jobs


def test_reset_mid_traffic(rng):
    jobs = []
    for cut in (2, 9):
        job = random_job(rng, rows=300, max_len=60)
        job.kind, job.cut = RESET, cut
        jobs += [job, text_job(rng, "a%", [b"ba", b"ab", b"", None]), random_job(rng, rows=60)]
    return jobs


def test_fifo_full(rng):
    # Four rows a transfer against a slow leaf stream fill the verdict FIFO
    rows = [random_row(rng, SMALL, 3, null_pct=0.3, empty_pct=0.4) for _ in range(2000)]
    return [text_job(rng, "%a%", rows, pack=GREEDY), text_job(rng, "_", rows[:500], pack=GREEDY)]


def test_rate(rng, length, count):
    row = bytes(rng.choice(SMALL) for _ in range(length))
    rows = [row if rng.random() < 0.5 else bytes(rng.choice(SMALL) for _ in range(length))
            for _ in range(count)]
    return [text_job(rng, "%ab%c", rows, pack=GREEDY)]


TESTS = {
    "first_row_after_reset": test_first_row_after_reset,
    "first_row_after_flush": test_first_row_after_flush,
    "zero_rows": test_zero_rows,
    "no_part": test_no_part,
    "ilike_case_bytes": test_ilike_case_bytes,
    "ilike_random": test_ilike_random,
    "pct_positions": test_pct_positions,
    "empty_after_pct": test_empty_after_pct,
    "sixteen_empty_rows_last": test_sixteen_empty_rows_last,
    "class3": test_class3,
    "beat_boundary": test_beat_boundary,
    "special_patterns": test_special_patterns,
    "pattern_64": test_pattern_64,
    "empty_null_mix": test_empty_null_mix,
    "long_strings": test_long_strings,
    "random": test_random,
    "bubbles": test_random,
    "flush_mid_row": test_flush_mid_row,
    "flush_mid_walk": test_flush_mid_walk,
    "reset_mid_traffic": test_reset_mid_traffic,
    "fifo_full": test_fifo_full,
    "rate_8": lambda rng: test_rate(rng, 8, 4096),
    "rate_100": lambda rng: test_rate(rng, 100, 600),
}


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in TESTS:
        sys.exit("usage: gen_like.py <%s> <seed> <file>" % "|".join(sorted(TESTS)))
    rng = random.Random("%s-%s" % (sys.argv[1], sys.argv[2]))
    jobs = TESTS[sys.argv[1]](rng)
    with open(sys.argv[3], "w") as out:
        out.write("jobs %d\n" % len(jobs))
        for job in jobs:
            for line in job.lines():
                out.write(line + "\n")


if __name__ == "__main__":
    main()
