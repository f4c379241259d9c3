#!/usr/bin/env python3
# ============================================================================
# check_like.py : LIKE verdicts of the model against Python re
# ============================================================================
"""Usage: check_like.py <case file>

Each line holds one case: fold flag, pattern bytes in hex, pattern classes as
digits, text bytes in hex and the model's verdict (1 match, 0 no match). An
empty field is written as "-". Exit status 0 when every verdict agrees, 1 on
a disagreement and 2 on a malformed or empty file.
"""

import re
import sys

ANY_ONE, ANY_SEQ = 1, 2


def fold(data):
    return bytes(b + 0x20 if 0x41 <= b <= 0x5A else b for b in data)


def field(text):
    return b"" if text == "-" else bytes.fromhex(text)


def regex(pattern, classes, ilike):
    parts = []
    for byte, cls in zip(pattern, classes):
        if cls == ANY_ONE:
            parts.append(b".")
        elif cls == ANY_SEQ:
            if not parts or parts[-1] != b".*":
                parts.append(b".*")
        else:
            literal = bytes([byte])
            parts.append(re.escape(fold(literal) if ilike else literal))
    return re.compile(b"".join(parts), re.DOTALL)


def main():
    if len(sys.argv) != 2:
        print(__doc__)
        return 2
    cases = 0
    wrong = 0
    try:
        with open(sys.argv[1]) as handle:
            for number, line in enumerate(handle, 1):
                words = line.split()
                if len(words) != 5:
                    raise ValueError("line %d has %d fields" % (number, len(words)))
                ilike = words[0] == "1"
                pattern = field(words[1])
                classes = [] if words[2] == "-" else [int(c) for c in words[2]]
                text = field(words[3])
                if len(classes) != len(pattern) or any(c > 3 for c in classes):
                    raise ValueError("line %d: pattern and classes differ" % number)
                subject = fold(text) if ilike else text
                expected = regex(pattern, classes, ilike).fullmatch(subject) is not None
                cases += 1
                if int(words[4]) != int(expected):
                    wrong += 1
                    if wrong <= 10:
                        print("line %d: model %s, re %d: %s" % (number, words[4], expected,
                                                                line.strip()))
    except (OSError, ValueError) as error:
        print("check_like: %s" % error)
        return 2
    if cases == 0:
        print("check_like: no cases")
        return 2
    print("check_like: %d cases, %d disagree" % (cases, wrong))
    return 1 if wrong else 0


if __name__ == "__main__":
    sys.exit(main())
