#!/usr/bin/env python3
import re
import sys

from summary import read_summary

FIGURES = {
    "timing": {
        "period_ps": float,
        "setup_slack_wc_ps": float,
        "setup_tns_wc_ps": float,
        "hold_slack_wc_ps": float,
        "hold_tns_wc_ps": float,
        "setup_slack_bc_ps": float,
        "setup_tns_bc_ps": float,
        "hold_slack_bc_ps": float,
        "hold_tns_bc_ps": float,
        "setup_failing_endpoints": int,
        "hold_failing_endpoints": int,
    },
    "area": {
        "cells": int,
        "cell_area_um2": float,
        "macros": int,
        "macro_area_um2": float,
        "core_area_um2": float,
        "utilization_pct": float,
    },
    "power": {
        "total_wc_w": float,
        "total_bc_w": float,
    },
    "routing": {
        "unrouted_nets": int,
        "drc_violations": int,
    },
}
PATH_LINE = re.compile(r"^(WC|BC) (max|min) (-?\d+(?:\.\d+)?) (\S+) (\S+)$")


def fail(message):
    print(f"layout report check failed: {message}", file=sys.stderr)
    sys.exit(1)


def parse(path):
    figures, groups = read_summary(path, FIGURES, PATH_LINE, fail)
    paths = [(corner, delay, float(slack), start, end) for corner, delay, slack, start, end in groups]
    for corner, delay in (("WC", "max"), ("BC", "min")):
        if not any(p[0] == corner and p[1] == delay for p in paths):
            fail(f"{path}: no {delay} path at {corner} in [paths]")
    return figures, paths


def main():
    if len(sys.argv) != 2:
        fail("usage: check_layout.py SUMMARY")
    figures, paths = parse(sys.argv[1])
    timing = figures["timing"]
    area = figures["area"]
    power = figures["power"]
    routing = figures["routing"]

    print(f"clock period             {timing['period_ps']:.1f} ps")
    for corner in ("wc", "bc"):
        print(f"{corner.upper()} setup slack (TNS)    "
              f"{timing[f'setup_slack_{corner}_ps']:.1f} ps "
              f"({timing[f'setup_tns_{corner}_ps']:.1f} ps)")
        print(f"{corner.upper()} hold slack (TNS)     "
              f"{timing[f'hold_slack_{corner}_ps']:.1f} ps "
              f"({timing[f'hold_tns_{corner}_ps']:.1f} ps)")
    print(f"failing endpoints        {timing['setup_failing_endpoints']} setup, "
          f"{timing['hold_failing_endpoints']} hold")
    print(f"cells                    {area['cells']} ({area['macros']} macros)")
    print(f"cell area                {area['cell_area_um2']:.1f} um2 "
          f"({area['macro_area_um2']:.1f} um2 in macros)")
    print(f"core area, utilization   {area['core_area_um2']:.1f} um2, "
          f"{area['utilization_pct']:.1f} %")
    print(f"power WC, BC             {power['total_wc_w']:.4g} W, {power['total_bc_w']:.4g} W")
    print(f"unrouted nets            {routing['unrouted_nets']}")
    print(f"router DRC violations    {routing['drc_violations']}")
    print("worst paths (corner, check, slack ps, start, end):")
    for corner, delay, slack, start, end in paths:
        print(f"  {corner} {delay} {slack:9.1f}  {start}  {end}")

    faults = []
    if routing["unrouted_nets"] > 0:
        faults.append(f"{routing['unrouted_nets']} nets are unrouted")
    if routing["drc_violations"] > 0:
        faults.append(f"the router left {routing['drc_violations']} DRC violations")
    for corner in ("wc", "bc"):
        if timing[f"setup_slack_{corner}_ps"] < 0:
            faults.append(f"setup slack is negative at {corner.upper()}")
        if timing[f"hold_slack_{corner}_ps"] < 0:
            faults.append(f"hold slack is negative at {corner.upper()}")
    if faults:
        fail("; ".join(faults))


if __name__ == "__main__":
    main()
