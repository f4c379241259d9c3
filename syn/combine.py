#!/usr/bin/env python3
# ============================================================================
# combine.py : block synthesis report from the unit reports
# ============================================================================

import re
import sys

FIELDS = ("Cells", "Flops", "Latches", "Macros", "Black boxes",
          "Worst setup slack", "Total negative slack", "Failing endpoints",
          "Worst hold slack", "Total negative hold slack",
          "Failing hold endpoints", "Of them at macro inputs")
COLUMNS = ("Cells", "Flops", "Macros", "Worst setup slack",
           "Failing endpoints", "Worst hold slack", "Failing hold endpoints")


def fail(message):
    sys.exit(f"combine.py: {message}")


def read_part(folder, part):
    path = f"{folder}/{part}/synth.rpt"
    sections = {}
    name = None
    with open(path) as file:
        for line in file:
            line = line.rstrip()
            if re.fullmatch(r"\d+ [A-Z][a-z ]+", line):
                name = line
                sections[name] = []
            elif name and line:
                sections[name].append(line)
    for name in ("1 Summary", "4 Worst paths", "5 Hold paths"):
        if name not in sections:
            fail(f"no {name} section in {path}")

    summary = {}
    for line in sections["1 Summary"]:
        match = re.match(r"\s+(\S.*?)\s{2,}(-?\d+)( ps)?$", line)
        if match:
            summary[match.group(1)] = int(match.group(2))
    for field in FIELDS:
        if field not in summary:
            fail(f"no {field} in {path}")

    # A black box in a unit is a module that was not found
    if part != "glue" and summary["Black boxes"] > 0:
        fail(f"{path} has black boxes")

    paths = {}
    for name in ("4 Worst paths", "5 Hold paths"):
        paths[name] = []
        for line in sections[name]:
            match = re.match(r"\s+\d+\s+(-?\d+)\s+(\d+)\s+(\S.*)$", line)
            if match:
                paths[name].append((int(match.group(1)), match.group(2),
                                    part, match.group(3)))
    return summary, paths


def main():
    if len(sys.argv) < 3:
        fail("usage: combine.py FOLDER PART...")
    folder, parts = sys.argv[1], sys.argv[2:]
    with open(f"{folder}/rtl.txt") as file:
        rtl = file.read().strip()

    summaries = {}
    setup_paths = []
    hold_paths = []
    for part in parts:
        summaries[part], part_paths = read_part(folder, part)
        setup_paths += part_paths["4 Worst paths"]
        hold_paths += part_paths["5 Hold paths"]
    setup_paths.sort(key=lambda path: path[0])
    hold_paths.sort(key=lambda path: path[0])

    def total(field):
        return sum(summary[field] for summary in summaries.values())

    def worst(field):
        part = min(parts, key=lambda part: summaries[part][field])
        return f"{summaries[part][field]} ps ({part})"

    # Summary
    lines = ["1 Summary", ""]
    lines.append(f"  {'Design':<26} omq_top")
    lines.append(f"  {'RTL copied':<26} {rtl}")
    for field in ("Cells", "Flops", "Latches", "Macros"):
        lines.append(f"  {field:<26} {total(field)}")
    for field in ("Worst setup slack", "Total negative slack",
                  "Failing endpoints", "Worst hold slack",
                  "Total negative hold slack", "Failing hold endpoints",
                  "Of them at macro inputs"):
        if field.startswith("Worst"):
            value = worst(field)
        elif field.startswith("Total"):
            value = f"{total(field)} ps"
        else:
            value = total(field)
        lines.append(f"  {field:<26} {value}")
    lines += [
        "",
        "  Counts, negative slack and failing endpoints are sums over the",
        "  units and the glue. Each was synthesized and timed alone, with the",
        "  port budgets of the SDC at its boundary.",
        "",
    ]

    # Units
    lines += ["2 Units", ""]
    row = "  {:<8} {:>10} {:>9} {:>7} {:>11} {:>8} {:>10} {:>8}"
    lines.append(row.format("Unit", "Cells", "Flops", "Macros", "Setup (ps)",
                            "Failing", "Hold (ps)", "Failing"))
    for part in parts:
        lines.append(row.format(part, *(summaries[part][field]
                                        for field in COLUMNS)))
    lines.append("")

    # Worst setup and hold paths
    for title, paths in (("3 Worst paths", setup_paths),
                         ("4 Hold paths", hold_paths)):
        lines += [title, ""]
        lines.append(f"  {'':>4} {'Slack':>8} {'Depth':>6}  {'Unit':<6} "
                     "Start point -> end point")
        for rank, (slack, depth, part, points) in enumerate(paths[:20], 1):
            lines.append(f"  {rank:>4} {slack:>8} {depth:>6}  {part:<6} "
                         f"{points}")
        lines.append("")

    with open(f"{folder}/synth.rpt", "w") as file:
        file.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
