#!/usr/bin/env python3
# =============================================================================
# check_header.py : software header against the RTL include files
# =============================================================================
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
INCLUDES = ["omq_cfg.vh", "omq_regs.vh", "omq_job.vh"]
PARAM = re.compile(r"^\s*localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
SIZED = re.compile(r"^(\d+)'([hdb])([0-9a-fA-F_]+)$")


def rtl_values():
    values = {}
    for name in INCLUDES:
        for line in (ROOT / "rtl" / "include" / name).read_text().splitlines():
            match = PARAM.match(line)
            if not match:
                continue
            text = match.group(2).strip().replace("_", "")
            sized = SIZED.match(text)
            if sized:
                base = {"h": 16, "d": 10, "b": 2}[sized.group(2)]
                values[match.group(1)] = int(sized.group(3), base)
            elif text.isdigit():
                values[match.group(1)] = int(text)
            else:
                sys.exit(f"unparsed localparam in {name}: {line.strip()}")
    return values


def header_values():
    with tempfile.TemporaryDirectory() as build:
        binary = pathlib.Path(build) / "check_header"
        subprocess.run(["cc", "-std=c11", "-Wall", "-Werror", "-I", str(ROOT / "sw"),
                        "-o", str(binary), str(ROOT / "dv" / "header" / "check_header.c")],
                       check=True)
        output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    pairs = [line.split() for line in output.splitlines()]
    return {name: int(value) for name, value in pairs}


def main():
    rtl = rtl_values()
    header = header_values()
    failures = 0
    for name, value in header.items():
        if name not in rtl:
            print(f"ERROR {name}: in the header but not in the include files")
            failures += 1
        elif rtl[name] != value:
            print(f"ERROR {name}: header {value:#x}, include files {rtl[name]:#x}")
            failures += 1
    if not header:
        print("ERROR no values compared")
        failures += 1
    print(f"{len(header)} values compared, {failures} mismatches")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
