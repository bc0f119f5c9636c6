#!/usr/bin/env python3
"""Layout results of every block"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
PATH_LINE = re.compile(r"^path (\S+) (setup|hold) (-?\d+(?:\.\d+)?) (\S+) (\S+)$")
VIOLATIONS_LINE = re.compile(r"Number of violations = (\d+)\.")
SYNTH_CELLS_LINE = re.compile(r"^\s*(\d+)\s+\S+\s+cells$", re.MULTILINE)
INSTANCE_LINE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s+\S+\s*\((?:\.|$)", re.MULTILINE)
PHYSICAL_CELL = re.compile(r"^(TAPCELL|FILLER|DECAP)")


class ReportError(Exception):
    pass


def read_blocks(blocks_file):
    blocks = []
    for line in Path(blocks_file).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            blocks.append(line.split()[0])
    return blocks


def read_summary(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    result = {"paths": {}}
    ended = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = PATH_LINE.match(line)
        fields = line.split()
        if match:
            corner, check, slack, start, end = match.groups()
            result["paths"][(corner, check)] = (float(slack), start, end)
        elif len(fields) == 2 and fields[0] in ("block", "top"):
            result[fields[0]] = fields[1]
        elif len(fields) == 2 and fields[0] in ("signal_nets", "unrouted_nets", "instances") \
                and fields[1].isdigit():
            result[fields[0]] = int(fields[1])
        elif line == "end":
            ended = True
        else:
            raise ReportError(f"{path}:{number}: line not understood: {line}")
    if not ended:
        raise ReportError(f"{path} ends early")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in result["paths"]:
                raise ReportError(f"{path} has no {check} path at corner {corner}")
    for key in ("signal_nets", "unrouted_nets"):
        if key not in result:
            raise ReportError(f"{path} has no {key}")
    if result["signal_nets"] == 0:
        raise ReportError(f"{path} counts no signal nets")
    return result


def read_drc(block_dir):
    log = block_dir / "route.log"
    report = block_dir / "route_drc.rpt"
    if not log.is_file():
        raise ReportError(f"{log} is missing")
    if not report.is_file():
        raise ReportError(f"{report} is missing")
    counts = VIOLATIONS_LINE.findall(log.read_text())
    if not counts:
        raise ReportError(f"{log} gives no violation count")
    logged = int(counts[-1])
    reported = sum(1 for line in report.read_text().splitlines()
                   if line.startswith("violation type"))
    if logged != reported:
        raise ReportError(f"{log} counts {logged} violations and {report} lists {reported}")
    return logged


def count_cells(block_dir):
    stat = block_dir / "synth" / "cells.txt"
    if not stat.is_file():
        raise ReportError(f"{stat} is missing")
    counts = SYNTH_CELLS_LINE.findall(stat.read_text())
    if not counts:
        raise ReportError(f"{stat} gives no cell count")
    synthesized = int(counts[-1])
    routed = sum(1 for name in INSTANCE_LINE.findall((block_dir / "6_final.v").read_text())
                 if name != "module" and not PHYSICAL_CELL.match(name))
    if routed == 0:
        raise ReportError(f"{block_dir / '6_final.v'} holds no cells")
    return synthesized, routed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/pnr", help="folder of the block results")
    parser.add_argument("--blocks-file", default="pnr/blocks", help="list of blocks")
    parser.add_argument("blocks", nargs="*", help="blocks to report, all of the list if none")
    args = parser.parse_args()

    build = Path(args.build)
    blocks = args.blocks or read_blocks(args.blocks_file)
    if not blocks:
        print("pnr report: no blocks")
        return 1

    header = (f"{'Block':<24} {'Corner':<6} {'Setup (ps)':>11} {'Hold (ps)':>10} {'DRC':>5} {'Unrouted':>9} "
              f"{'Cells':>9} {'Routed':>9}  Result")
    print(header)
    print("-" * len(header))
    failures = []
    paths = []
    netlists = []
    for block in blocks:
        block_dir = build / block
        try:
            summary = read_summary(block_dir / "summary.txt")
            drc = read_drc(block_dir)
            if not (block_dir / "6_final.v").is_file():
                raise ReportError(f"{block_dir / '6_final.v'} is missing")
            synthesized, routed = count_cells(block_dir)
        except (ReportError, OSError) as error:
            try:
                drc_text = str(read_drc(block_dir))
            except (ReportError, OSError):
                drc_text = "-"
            print(f"{block:<24} {'-':<6} {'-':>11} {'-':>10} {drc_text:>5} {'-':>9} {'-':>9} {'-':>9}  FAIL")
            failures.append(f"{block}: {error}")
            continue
        block_ok = drc == 0 and summary["unrouted_nets"] == 0
        for corner in CORNERS:
            setup = summary["paths"][(corner, "setup")]
            hold = summary["paths"][(corner, "hold")]
            corner_ok = drc == 0 and summary["unrouted_nets"] == 0 and setup[0] >= 0 and hold[0] >= 0
            block_ok = block_ok and corner_ok
            print(f"{block:<24} {corner:<6} {setup[0]:>11.1f} {hold[0]:>10.1f} {drc:>5} "
                  f"{summary['unrouted_nets']:>9} {synthesized:>9} {routed:>9}  {'ok' if corner_ok else 'FAIL'}")
            for check, (slack, start, end) in (("setup", setup), ("hold", hold)):
                if slack < 0:
                    paths.append(f"{block} {corner} {check} {slack:.1f} ps from {start} to {end}")
        if not block_ok:
            failures.append(f"{block}: misses")
        netlists.append(f"{block_dir / '6_final.v'} ({block_dir / 'rtl.txt'})")

    if paths:
        print("\nFailing paths:")
        for line in paths:
            print(f"  {line}")
    if netlists:
        print("\nRouted netlists:")
        for line in netlists:
            print(f"  {line}")
    print(f"\npnr report: {len(blocks)} blocks, {len(failures)} failing")
    for line in failures:
        print(f"  {line}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
